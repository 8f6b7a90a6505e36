# =============================================================================
# vmd_env.py : top-level testbench environment and memory model
# =============================================================================

import gc

# Collection during import
# The imports below build large module graphs, and the collector would walk
# them many times over. It stays off until they are in and frozen.
gc.disable()

import logging  # noqa: E402
import math
import os
import random
import sys
import time
from collections import deque
from dataclasses import dataclass, replace
from functools import lru_cache
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, First, ReadOnly, RisingEdge, Timer, Waitable
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiBurstType, AxiResp
from cocotbext.axi.memory import Memory

try:
    import vmd_model  # noqa: F401
except ImportError:
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from vmd_model import build as listbuild  # noqa: E402
from vmd_model import image, model, numeric, reference, scenario, spread, tables  # noqa: E402
from vmd_model import system as water  # noqa: E402

# Garbage collector
# The per-cycle coroutines leave many short-lived objects, and at the default
# thresholds the collector traverses the heap every few cycles. Everything
# imported is frozen out of its scans, and collections are made rarer.
gc.freeze()
gc.set_threshold(50000, 20, 20)
gc.enable()

CLOCK_PS        = 2500
READ_LATENCY    = (50, 200)
WRITE_LATENCY   = (2, 40)
MAX_READS       = 16
MAX_WRITES      = 16
BEAT_BYTES      = 64
RING_SIZE       = 64
CANARY          = 0xA5
RESP_OKAY       = 0
RESP_SLVERR     = 2
RESP_DECERR     = 3

ACCUM_FORCE_BITS = 48
ACCUM_FLAGS_LSB  = 144

UTILIZATION_TARGET = 0.85
GAP_TARGET         = 64
FORCE_RMS_TARGET   = 1e-4
ENERGY_TARGET      = 1e-5
GROUP_TARGET       = 1e-5

SINGLE_RUN = "one RUN_PAIRS, and the target is stated between back-to-back runs"

BOX_NAMES  = ("BOX_X", "BOX_Y", "BOX_Z")
TILT_NAMES = ("BOX_BX", "BOX_CX", "BOX_CY")


def pause_pattern(rng, probability):
    """Endless random pause bits for a channel."""
    while True:
        yield rng.random() < probability


def known(value):
    """Integer of a sampled field, or -1 when any bit is unknown."""
    try:
        return int(value)
    except ValueError:
        return -1


def strobed_bytes(value, strobe):
    """Bytes of a beat under set strobes; None for a byte with unknown bits."""
    try:
        data = int(value).to_bytes(BEAT_BYTES, "little")
        return {k: data[k] for k in range(BEAT_BYTES) if strobe >> k & 1}
    except ValueError:
        bits = str(value)[::-1]
        out = {}
        for k in range(BEAT_BYTES):
            if strobe >> k & 1:
                chunk = bits[8 * k:8 * k + 8][::-1]
                out[k] = int(chunk, 2) if set(chunk) <= {"0", "1"} else None
        return out


def strobed_runs(data):
    """Runs of consecutive known bytes in a map of offset to byte, as (offset, bytes)."""
    runs = []
    start = None
    run = bytearray()
    for k in sorted(data):
        byte = data[k]
        if byte is None:
            continue
        if start is not None and k == start + len(run):
            run.append(byte)
            continue
        if start is not None:
            runs.append((start, bytes(run)))
        start = k
        run = bytearray([byte])
    if start is not None:
        runs.append((start, bytes(run)))
    return runs


class EdgeCount(Waitable):
    """The count-th rising edge from now, as ClockCycles gives it, with one
    timer in place of a wake-up at every edge. Fit only where nothing hangs
    on the order of tasks at that edge, such as a time-out."""

    def __init__(self, clock, count, rise_phase):
        self.clock = clock
        self.count = count
        self.rise_phase = rise_phase

    async def _wait(self):
        now = int(get_sim_time("ps"))
        phase = (now - self.rise_phase) % CLOCK_PS
        to_edge = CLOCK_PS - phase
        if phase == 0 and known(self.clock.value) != 1:
            to_edge = 0
        edge = now + to_edge + (self.count - 1) * CLOCK_PS
        if self.count > 1:
            await Timer(edge - CLOCK_PS + 1 - now, "ps")
        await RisingEdge(self.clock)
        assert int(get_sim_time("ps")) == edge, "edge count %d from %d ps ended at %d ps" % (
            self.count, now, int(get_sim_time("ps")))
        return self


def module_build(module_name):
    return "large" if module_name.endswith("_large") else "small"


# -----------------------------------------------------------------------------
# AXI4 memory
# -----------------------------------------------------------------------------
# AxiRamRead answers one burst at a time with no latency. This subclass takes
# every address as it arrives, gives each burst its own random latency and
# returns the data of ready bursts interleaved beat by beat, so that up to 16
# bursts are in flight as in a real memory system. Same-ID bursts keep their
# order. Beats that touch an error range return that range's response.
@dataclass
class ReadBurst:
    arid: int
    address: int
    beats: int
    ready_cycle: int
    sent: int = 0


class LatencyAxiRamRead(AxiRamRead):
    def __init__(self, bus, clock, reset, env, **kwargs):
        self.env = env
        self.pending = []
        self._send_cr = None
        self._send_wake = Event()
        super().__init__(bus, clock, reset, reset_active_level=False, **kwargs)
        self.ar_channel.queue_occupancy_limit = MAX_READS + 2

    def _handle_reset(self, state):
        if state:
            if self._send_cr is not None:
                self._send_cr.cancel()
                self._send_cr = None
            self.pending = []
        super()._handle_reset(state)
        if not state and self._send_cr is None:
            self._send_cr = cocotb.start_soon(self._send_read())

    async def _process_read(self):
        env = self.env
        while True:
            ar = await self.ar_channel.recv()
            arid = int(ar.arid)
            address = int(ar.araddr)
            length = int(ar.arlen) + 1
            env.expect(known(ar.arsize) == 6, "arsize %d" % known(ar.arsize))
            env.expect(known(ar.arburst) == AxiBurstType.INCR, "arburst %d" % known(ar.arburst))
            env.expect(length <= 16, "arlen %d" % (length - 1))
            env.expect(address % BEAT_BYTES == 0, "unaligned read 0x%x" % address)
            env.expect((address & 0xFFF) + BEAT_BYTES * length <= 0x1000, "read crosses 4 KB at 0x%x" % address)
            fields = (known(ar.arlock), known(ar.arcache), known(ar.arprot), known(ar.arqos))
            env.expect(fields == (0, 0b0011, 0, 0), "read lock, cache, prot, qos %s" % (fields,))
            env.expect(len(self.pending) < MAX_READS, "more than 16 reads outstanding")
            latency = env.rng.randint(*env.latency_at(address))
            self.pending.append(ReadBurst(arid, address, length, env.cycle + latency))
            env.read_bursts += 1
            env.read_log.append((address, length))
            self._send_wake.set()

    async def _send_read(self):
        env = self.env
        while True:
            ready = []
            seen = set()
            for burst in self.pending:
                if burst.arid in seen:
                    continue
                seen.add(burst.arid)
                if burst.ready_cycle <= env.cycle:
                    ready.append(burst)
            if not ready:
                # sleep until the earliest burst is due or a new one arrives
                self._send_wake.clear()
                if not self.pending:
                    await self._send_wake.wait()
                else:
                    wait = min(b.ready_cycle for b in self.pending) - env.cycle
                    await First(ClockCycles(self.clock, max(1, wait)), self._send_wake.wait())
                continue
            burst = env.rng.choice(ready)
            beat_address = burst.address + BEAT_BYTES * burst.sent
            r = self.r_channel._transaction_obj()
            r.rid = burst.arid
            r.rresp = env.read_response(beat_address)
            r.rdata = int.from_bytes(self.read(beat_address, BEAT_BYTES), "little") if r.rresp == RESP_OKAY else 0
            burst.sent += 1
            r.rlast = burst.sent == burst.beats
            if r.rlast:
                self.pending.remove(burst)
            await self.r_channel.send(r)


class CheckedAxiRamWrite(AxiRamWrite):
    def __init__(self, bus, clock, reset, env, **kwargs):
        self.env = env
        self.responses = []
        self._resp_cr = None
        self._resp_wake = Event()
        self.outstanding = 0
        super().__init__(bus, clock, reset, reset_active_level=False, **kwargs)
        self.aw_channel.queue_occupancy_limit = MAX_WRITES + 2
        self.w_channel.queue_occupancy_limit = 4

    def _handle_reset(self, state):
        if state:
            if self._resp_cr is not None:
                self._resp_cr.cancel()
                self._resp_cr = None
            self.responses = []
            self.outstanding = 0
        super()._handle_reset(state)
        if not state and self._resp_cr is None:
            self._resp_cr = cocotb.start_soon(self._send_responses())

    async def _process_write(self):
        env = self.env
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr)
            length = int(aw.awlen) + 1
            self.outstanding += 1
            env.expect(self.outstanding <= MAX_WRITES, "more than 16 writes outstanding")
            env.expect(known(aw.awid) == 0, "awid %d" % known(aw.awid))
            env.expect(known(aw.awsize) == 6, "awsize %d" % known(aw.awsize))
            env.expect(known(aw.awburst) == AxiBurstType.INCR, "awburst %d" % known(aw.awburst))
            env.expect(length <= 16, "awlen %d" % (length - 1))
            env.expect(address % BEAT_BYTES == 0, "unaligned write 0x%x" % address)
            env.expect((address & 0xFFF) + BEAT_BYTES * length <= 0x1000, "write crosses 4 KB at 0x%x" % address)
            fields = (known(aw.awlock), known(aw.awcache), known(aw.awprot), known(aw.awqos))
            env.expect(fields == (0, 0b0011, 0, 0), "write lock, cache, prot, qos %s" % (fields,))
            resp = RESP_OKAY
            for n in range(length):
                w = await self.w_channel.recv()
                beat_address = address + BEAT_BYTES * n
                strobe = known(w.wstrb)
                env.expect(strobe >= 0, "unknown wstrb at 0x%x" % beat_address)
                env.expect(known(w.wlast) == int(n == length - 1), "wlast at beat %d of %d" % (n, length))
                fault = env.write_response(beat_address)
                if fault != RESP_OKAY:
                    resp = fault
                elif strobe > 0:
                    data = strobed_bytes(w.wdata, strobe)
                    env.expect(None not in data.values(), "unknown write data at 0x%x" % beat_address)
                    for offset, run in strobed_runs(data):
                        self.write(beat_address + offset, run)
                    env.write_log.append((beat_address, strobe))
            delay = env.rng.randint(*env.write_latency)
            self.responses.append((env.cycle + delay, resp))
            self._resp_wake.set()

    async def _send_responses(self):
        while True:
            if not self.responses:
                self._resp_wake.clear()
                await self._resp_wake.wait()
                continue
            wait = self.responses[0][0] - self.env.cycle
            await ClockCycles(self.clock, max(1, wait))
            while self.responses and self.responses[0][0] <= self.env.cycle:
                _, resp = self.responses.pop(0)
                b = self.b_channel._transaction_obj()
                b.bid = 0
                b.bresp = resp
                await self.b_channel.send(b)
                self.outstanding -= 1


class VmdMemory(Memory):
    def __init__(self, bus, clock, reset, env):
        super().__init__(size=1 << 48)
        self.write_if = CheckedAxiRamWrite(bus.write, clock, reset, env, mem=self.mem)
        self.read_if = LatencyAxiRamRead(bus.read, clock, reset, env, mem=self.mem)


class DualMemory:
    """Test inputs go to the memory model and to the model's own image."""

    def __init__(self, ram, shadow):
        self.ram = ram
        self.shadow = shadow

    def write(self, address, data):
        self.ram.write(address, bytes(data))
        self.shadow.write(address, bytes(data))

    def read(self, address, length):
        return self.shadow.read(address, length)


# -----------------------------------------------------------------------------
# Grid-unit sink
# -----------------------------------------------------------------------------
# The sink drives m_axis_grid_tready from a pattern, takes every beat, checks
# the stream rules in every cycle and compares each beat, in ring order, with
# the packets that the model sent. Only a packet marked as cut may end early,
# and then with a closing beat.
GRID_BEATS_PER_ATOM = 4
QUIET_CYCLES        = 16
GRID_CHARGE_SCALE   = 1 << 16


def ready_high():
    while True:
        yield True


def ready_low():
    while True:
        yield False


def ready_random(rng, probability):
    while True:
        yield rng.random() < probability


def ready_stretches(rng, low, high):
    """Low and high in turn, each stretch drawn from its (shortest, longest) range."""
    while True:
        for _ in range(rng.randint(*low)):
            yield False
        for _ in range(rng.randint(*high)):
            yield True


@dataclass
class GridTransfer:
    cycle: int
    beat: spread.Beat


@dataclass
class GridPacket:
    beats: list                          # spread.Beat, as the model sends them
    charges: np.ndarray                  # charge of every atom of the packet
    first: int
    cut: bool = False                    # an abort or reset may end it early
    received: int = 0
    group_sum: int = 0                   # values of the atom being received


def beat_difference(got, expected):
    if got.user != expected.user or got.last != expected.last:
        return "tuser 0x%07x tlast %d, expected tuser 0x%07x tlast %d" % (got.user, got.last, expected.user,
                                                                         expected.last)
    values = got.values()
    wanted = expected.values()
    k = next(k for k in range(len(values)) if values[k] != wanted[k])
    return "value (b=%d, c=%d) %d, expected %d" % (k // 4, k % 4, values[k], wanted[k])


class SpreadTracingModel(model.VmdModel):
    """The model, keeping the charges of every spread as they were when it was taken."""

    def reset(self):
        super().reset()
        self.spread_inputs = []

    def execute(self, address):
        known_spreads = len(self.spreads)
        cause = super().execute(address)
        for record in self.spreads[known_spreads:]:
            self.spread_inputs.append(self.atom_charge[record.first:record.first + record.count].copy())
        return cause


class GridSink:
    def __init__(self, env, patterns=False):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random("grid sink %d" % env.seed)
        self.patterns = patterns
        self.pattern = ready_high()
        self.steady = 1
        self.ready = 1
        self.transfers = []
        self.packets = deque()
        self.pulled = 0
        self.stalls = 0
        self.held = None
        self.reset_before = False
        self.hold_after_last = False
        self.abandoned = []
        self.last_valid = -1
        self.idle_cycles = 0
        self.task = None

    def start(self):
        if self.task is None:
            self.task = cocotb.start_soon(self.monitor())

    # -------------------------------------------------------------------------
    # tready
    # -------------------------------------------------------------------------
    def set_pattern(self, pattern, steady=None):
        """New tready pattern; steady is its value if it never changes."""
        if steady is None or steady != self.steady:
            assert self.patterns, "tready patterns on the grid sink need make_env(..., grid_patterns=True)"
        self.pattern = pattern
        self.steady = steady

    def ready_high(self):
        self.set_pattern(ready_high(), 1)

    def ready_low(self):
        self.set_pattern(ready_low(), 0)

    def ready_random(self, probability):
        self.set_pattern(ready_random(self.rng, probability))

    def ready_stretches(self, low=(16, 256), high=(16, 128)):
        self.set_pattern(ready_stretches(self.rng, low, high))

    def random_ready(self):
        """Draw one of the patterns for a test; returns its name for the log."""
        assert self.patterns, "tready patterns on the grid sink need make_env(..., grid_patterns=True)"
        kind = self.rng.randrange(3)
        if kind == 0:
            self.ready_high()
            return "tready high"
        if kind == 1:
            probability = self.rng.choice((0.3, 0.5, 0.8))
            self.ready_random(probability)
            return "tready random at %.1f" % probability
        self.ready_stretches()
        return "tready low in stretches"

    # -------------------------------------------------------------------------
    # Cycle monitor
    # -------------------------------------------------------------------------
    # Without patterns, tready stays high, and a cycle in which rst_n is high,
    # m_axis_grid_tvalid is low and no beat is held changes nothing. The
    # monitor then sleeps until either signal changes. A change in the
    # timestep of a rising edge is sampled in that cycle, as every cycle is
    # otherwise, and one between edges is sampled at the next edge. It waits
    # for QUIET_CYCLES such cycles in a row first, because waking costs more
    # than a few sampled cycles in the short gaps of a spread.
    async def monitor(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        reset = dut.rst_n
        valid = dut.m_axis_grid_tvalid
        tready = dut.m_axis_grid_tready
        while True:
            if self.quiet():
                await First(reset.value_change, valid.value_change)
                if int(get_sim_time("ps")) % CLOCK_PS == self.env.rise_phase:
                    await ReadOnly()
                    self.sample(self.ready)
                    continue

            await clock_edge
            ready = int(next(self.pattern))
            if ready != self.ready:
                tready.value = ready
                self.ready = ready
            await ReadOnly()
            self.sample(ready)

    def quiet(self):
        if self.last_valid != 0 or self.reset_before or self.held is not None:
            self.idle_cycles = 0
            return False
        self.idle_cycles += 1
        return not self.patterns and self.idle_cycles > QUIET_CYCLES and self.ready == self.steady

    def sample(self, ready):
        dut = self.dut
        env = self.env
        in_reset = known(dut.rst_n.value) != 1
        reset_before = self.reset_before
        self.reset_before = in_reset
        valid = known(dut.m_axis_grid_tvalid.value)
        self.last_valid = valid

        # the edge that ended the last cycle sampled rst_n low
        if reset_before:
            env.expect(valid == 0, "m_axis_grid_tvalid %s after an edge with rst_n low" %
                       dut.m_axis_grid_tvalid.value)
        if in_reset:
            self.held = None
            return

        held = self.held
        self.held = None
        if valid != 1:
            env.expect(valid == 0, "m_axis_grid_tvalid unknown")
            env.expect(held is None, "m_axis_grid_tvalid fell before the beat was taken: %s" % held)
            return
        beat = self.read_beat()
        if held is not None:
            changed = [name for name, a, b in (("tdata", held.data, beat.data), ("tuser", held.user, beat.user),
                                               ("tlast", held.last, beat.last)) if a != b]
            env.expect(not changed, "%s changed while the grid beat waited for tready" % ", ".join(changed))
        if ready:
            self.transfer(beat)
        else:
            self.stalls += 1
            self.held = beat

    def read_beat(self):
        dut = self.dut
        data = known(dut.m_axis_grid_tdata.value)
        user = known(dut.m_axis_grid_tuser.value)
        last = known(dut.m_axis_grid_tlast.value)
        self.env.expect(min(data, user, last) >= 0, "unknown bits in a valid grid beat")
        return spread.Beat(data, user, last == 1)

    def transfer(self, beat):
        self.transfers.append(GridTransfer(self.env.cycle, beat))
        self.check(beat)
        if beat.last and self.hold_after_last:
            self.hold_after_last = False
            self.ready_low()

    # -------------------------------------------------------------------------
    # Expected packets
    # -------------------------------------------------------------------------
    def pull(self):
        """Packets of the spreads that the model has taken since the last call."""
        records = self.env.model.spreads
        while self.pulled < len(records):
            record = records[self.pulled]
            charges = self.env.model.spread_inputs[self.pulled]
            self.packets.append(GridPacket(record.beats, charges, record.first))
            self.pulled += 1

    def expect_spread(self, frac, charges, first, count, grid, cut=True):
        """A spread that the model does not run, such as one that an abort or reset cuts."""
        self.pull()
        beats = spread.spread_beats(frac, charges, first, count, grid)
        self.packets.append(GridPacket(beats, np.asarray(charges[first:first + count]), first, cut))
        return beats

    def check(self, beat):
        env = self.env
        self.pull()
        if not self.packets:
            env.expect(False, "grid beat with no spread to send: %s" % beat)
            return
        packet = self.packets[0]
        if beat.abort:
            env.expect(beat == spread.Beat.closing(), "abort bit set on a beat that is not a closing beat: %s" % beat)
            env.expect(packet.cut and packet.received > 0, "closing beat with no packet open (spread from atom %d, "
                       "%d beats received)" % (packet.first, packet.received))
            self.packets.popleft()
            return

        position = packet.received
        expected = packet.beats[position]
        atom = position // GRID_BEATS_PER_ATOM
        if beat != expected:
            env.expect(False, "atom %d beat %d: %s" % (packet.first + atom, position % GRID_BEATS_PER_ATOM,
                                                       beat_difference(beat, expected)))
        packet.received += 1
        values = beat.values()
        charge = int(packet.charges[atom])
        env.expect(all(value * charge >= 0 for value in values), "atom %d beat %d: a value against the sign of "
                   "charge %d" % (packet.first + atom, position % GRID_BEATS_PER_ATOM, charge))
        packet.group_sum += sum(values)
        if packet.received % GRID_BEATS_PER_ATOM == 0:
            env.expect(packet.group_sum == charge * GRID_CHARGE_SCALE, "atom %d: values sum to %d, charge %d" % (
                packet.first + atom, packet.group_sum, charge))
            packet.group_sum = 0
        if packet.received == len(packet.beats):
            self.packets.popleft()

    def settle_abort(self):
        """Once an abort has ended: a cut packet that sent nothing is dropped, one left open is a fault."""
        self.pull()
        kept = deque()
        for packet in self.packets:
            if not packet.cut:
                kept.append(packet)
                continue
            self.env.expect(packet.received == 0, "spread from atom %d left open after %d of %d beats" % (
                packet.first, packet.received, len(packet.beats)))
            self.abandoned.append(packet)
        self.packets = kept

    def on_reset(self):
        """rst_n rises: every packet is abandoned, sent or not."""
        self.abandoned.extend(self.packets)
        self.packets = deque()
        self.pulled = 0
        self.held = None

    def pending(self):
        self.pull()
        return sum(len(packet.beats) - packet.received for packet in self.packets)

    def finish(self):
        self.pull()
        for packet in self.packets:
            self.env.expect(False, "spread from atom %d: %d of %d beats received" % (
                packet.first, packet.received, len(packet.beats)))

    # -------------------------------------------------------------------------
    # Waiting
    # -------------------------------------------------------------------------
    async def wait_until(self, predicate, timeout, what):
        start = self.env.cycle
        while not predicate():
            assert self.env.cycle - start < timeout, "%s not seen within %d cycles" % (what, timeout)
            await RisingEdge(self.dut.clk)
        return self.env.cycle - start

    async def wait_beats(self, count, timeout):
        """Wait until count beats have been transferred in all."""
        return await self.wait_until(lambda: len(self.transfers) >= count, timeout, "grid beat %d" % count)

    async def wait_presented(self, timeout):
        """Wait until a beat waits on tready."""
        return await self.wait_until(lambda: self.held is not None, timeout, "a grid beat waiting on tready")


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
@dataclass
class StepInfo:
    buffers: scenario.StepBuffers
    descriptors: list
    placed: list
    npairs: int
    cycles: int = 0
    group_store: int = None


class VmdEnv:
    def __init__(self, dut, build="small", seed=None, backpressure=0.2, read_latency=READ_LATENCY,
                 grid_patterns=False):
        self.dut = dut
        self.build = build
        self.cfg = model.BUILDS[build]
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger("cocotb.vmd_env")
        self.read_latency = read_latency
        self.write_latency = WRITE_LATENCY
        self.read_latency_ranges = []
        self.violations = []
        self.read_errors = []
        self.write_errors = []
        self.read_log = []
        self.write_log = []
        self.read_bursts = 0
        self.allowed_writes = []
        self.checked_stores = 0
        self.checked_groups = 0
        self.trailers = []
        self.group_checks = []

        self.shadow = image.MemoryImage()
        self.model = SpreadTracingModel(self.shadow, build)
        self.ram = VmdMemory(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, self)
        self.memory = DualMemory(self.ram, self.shadow)
        self.alloc = image.Allocator(base=0x4000_0000)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.ring = None
        self.rise_phase = None
        self.set_backpressure(backpressure)
        self.grid = GridSink(self, grid_patterns)

        # Hold reset from time zero, so that the channel models never sample
        # the unknown values that the block drives before its first edge.
        dut.rst_n.value = 0
        dut.m_axis_grid_tready.value = 1

    # -------------------------------------------------------------------------
    # Channels and checks
    # -------------------------------------------------------------------------
    def set_backpressure(self, probability):
        channels = [
            self.ram.read_if.ar_channel, self.ram.read_if.r_channel,
            self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.write_if.b_channel,
            self.axil.write_if.aw_channel, self.axil.write_if.w_channel, self.axil.write_if.b_channel,
            self.axil.read_if.ar_channel, self.axil.read_if.r_channel,
        ]
        for channel in channels:
            if probability > 0:
                channel.set_pause_generator(pause_pattern(random.Random(self.rng.random()), probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def expect(self, condition, message):
        if not condition:
            text = "cycle %d: %s" % (self.cycle, message)
            self.violations.append(text)
            self.log.error(text)

    def read_response(self, address):
        for low, high, resp in self.read_errors:
            if low < address + BEAT_BYTES and address < high:
                return resp
        return RESP_OKAY

    def write_response(self, address):
        for low, high, resp in self.write_errors:
            if low < address + BEAT_BYTES and address < high:
                return resp
        return RESP_OKAY

    def latency_at(self, address):
        """Read latency range of a burst: that of the first range holding it, else the default."""
        for low, high, latency in self.read_latency_ranges:
            if low <= address < high:
                return latency
        return self.read_latency

    def set_read_latency(self, low, high, latency):
        """Read latency (minimum, maximum) in cycles for bursts starting in [low, high)."""
        self.read_latency_ranges.append((low, high, tuple(latency)))

    def inject_read_error(self, low, high, resp=RESP_SLVERR):
        self.read_errors.append((low, high, resp))
        self.model.read_errors.append((low, high))

    def inject_write_error(self, low, high, resp=RESP_SLVERR):
        self.write_errors.append((low, high, resp))
        self.model.write_errors.append((low, high))

    def clear_errors(self):
        self.read_errors.clear()
        self.write_errors.clear()
        self.model.read_errors.clear()
        self.model.write_errors.clear()

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self, irq_enable=model.IRQ_FENCE | model.IRQ_ERROR | model.IRQ_ABORT):
        Clock(self.dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        await self.reset()
        await self.wait_sweep()
        await self.write_reg("IRQ_ENABLE", irq_enable)

    async def reset(self, cycles=20, first_access=None):
        """Reset the block and the memory model together.

        first_access, a coroutine function, is started as rst_n rises so that
        its register transfer is presented in the first cycle after reset.
        Returns its task and the register handshakes seen at the end of that
        cycle.
        """
        dut = self.dut
        await RisingEdge(dut.clk)
        self.rise_phase = int(get_sim_time("ps")) % CLOCK_PS
        self.grid.start()
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.check_outputs_quiet()
        # The register port's random pauses would hold back the first access,
        # so they rest until its cycle has passed.
        register_channels = [self.axil.write_if.aw_channel, self.axil.write_if.w_channel,
                             self.axil.read_if.ar_channel]
        paused = [(channel, channel._pause_generator) for channel in register_channels]
        if first_access is not None:
            for channel, _ in paused:
                channel.clear_pause_generator()
                channel.pause = False

        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.checked_stores = 0
        self.checked_groups = 0
        self.trailers = []
        self.grid.on_reset()
        self.ring = None
        task = cocotb.start_soon(first_access()) if first_access is not None else None

        # the first edge samples rst_n high; the next one ends the first cycle
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        handshake = {
            "ar": int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value),
            "aw": int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value),
            "w": int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value),
        }
        if first_access is not None:
            for channel, generator in paused:
                channel.set_pause_generator(generator)
        return task, handshake

    def check_outputs_quiet(self):
        dut = self.dut
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                     "m_axi_arvalid", "m_axi_rready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
                     "m_axis_grid_tvalid", "irq"):
            value = getattr(dut, name).value
            self.expect(value.is_resolvable and int(value) == 0, "%s not low in reset (%s)" % (name, value))

    async def wait_sweep(self, timeout=2000):
        await self.wait_status(lambda s: not s & model.STATUS_SWEEP, timeout, "reset sweep")

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def write_reg(self, name, value, strobe=0xF, offset=None, expect_resp="OKAY"):
        """Register write to the block and the model; strobe bytes must be contiguous."""
        address = model.OFFSET[name] if offset is None else offset
        lanes = [k for k in range(4) if strobe >> k & 1]
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
        resp = await self.axil.write(address + lanes[0], data)
        expected = self.model.write(address, value, strobe)
        self.expect(expected == expect_resp, "model answered %s for %s" % (expected, name))
        got = "OKAY" if resp.resp == AxiResp.OKAY else "SLVERR" if resp.resp == AxiResp.SLVERR else str(resp.resp)
        assert got == expected, "write 0x%03x: response %s, expected %s" % (address, got, expected)

    async def read_reg(self, name=None, offset=None):
        address = model.OFFSET[name] if offset is None else offset
        resp = await self.axil.read(address, 4)
        return int.from_bytes(resp.data, "little"), resp.resp

    async def reg(self, name):
        value, resp = await self.read_reg(name)
        assert resp == AxiResp.OKAY, "read %s: response %s" % (name, resp)
        return value

    async def check_reg(self, name):
        value, resp = await self.read_reg(name)
        expected, mask, expected_resp = self.model.read(model.OFFSET[name])
        assert (resp == AxiResp.OKAY) == (expected_resp == "OKAY"), "read %s: response %s" % (name, resp)
        assert value & mask == expected & mask, "%s reads 0x%08x, expected 0x%08x (mask 0x%08x)" % (
            name, value, expected, mask)
        return value

    async def check_registers(self, names=("RING_HEAD", "COMPLETED", "IRQ_STATUS", "ERR_CAUSE", "ERR_ADDR_LO",
                                           "ERR_ADDR_HI", "RUNS_STARTED", "FLAGS", "LOADED", "ATOM_COUNT",
                                           "STATUS", "ENERGY_LO", "ENERGY_HI")):
        for name in names:
            await self.check_reg(name)

    async def set_box(self, box_reg, tilt_reg=None):
        """Box registers; the off-diagonals (bx, cx, cy) are written only when given."""
        for name, value in zip(BOX_NAMES, box_reg):
            await self.write_reg(name, value)
        if tilt_reg is not None:
            for name, value in zip(TILT_NAMES, tilt_reg):
                await self.write_reg(name, value)

    def box_tilt(self, box):
        """Off-diagonals a step writes: those of a skewed box, or zeros over a skewed box left before."""
        tilt = tuple(getattr(box, "tilt_reg", None) or (0, 0, 0))
        if any(tilt) or any(self.model.regs[name] for name in TILT_NAMES):
            return tilt
        return None

    # -------------------------------------------------------------------------
    # Ring
    # -------------------------------------------------------------------------
    async def setup_ring(self, size=RING_SIZE, base=None):
        if base is None:
            base = self.alloc.alloc(size * image.DESC_BYTES, align=4096)
        self.ring = scenario.Ring(self.memory, base, size)
        await self.write_reg("RING_BASE_LO", base & 0xFFFFFFFF)
        await self.write_reg("RING_BASE_HI", base >> 32)
        await self.write_reg("RING_SIZE", size)
        return self.ring

    def put(self, descriptors):
        """Write descriptors into the ring without handing them over."""
        for desc in descriptors:
            if desc.opcode == image.OP_STORE_FORCES:
                self.allow_store(desc.address)
            elif desc.opcode == image.OP_STORE_GROUPS:
                self.allow_writes(desc.address, image.GROUP_BYTES)
        return self.ring.put(descriptors)

    async def submit(self, descriptors, model_stop=None):
        """Hand descriptors over with one doorbell.

        model_stop, an index into descriptors, makes the model execute only
        the descriptors before it, for a ring that an abort or reset will cut.
        """
        if self.ring is None:
            await self.setup_ring()
        assert len(descriptors) < self.ring.size, "%d descriptors do not fit a ring of %d" % (
            len(descriptors), self.ring.size)
        tail, placed = self.put(descriptors)
        if model_stop is None:
            await self.write_reg("RING_TAIL", tail)
        else:
            await self.raw_write("RING_TAIL", tail)
            self.model.hand_over(tail, stop_before=placed[model_stop] if model_stop < len(placed) else None)
        return placed

    async def wait_ring_room(self, count, timeout=200000):
        """Wait until count more descriptors fit behind those not yet taken."""
        start = self.cycle
        while True:
            head = await self.reg("RING_HEAD")
            pending = (self.ring.tail - head) % self.ring.size
            if pending + count < self.ring.size:
                return
            assert self.cycle - start < timeout, "ring stays full (RING_HEAD %d)" % head
            await ClockCycles(self.dut.clk, 32)

    async def raw_write(self, name, value):
        """Register write that the model does not follow."""
        resp = await self.axil.write(model.OFFSET[name], (value & 0xFFFFFFFF).to_bytes(4, "little"))
        assert resp.resp == AxiResp.OKAY, "write %s: response %s" % (name, resp.resp)

    async def abort(self, runs_cut=0):
        """CTRL.ABORT; the ring pointers restart at zero."""
        await self.raw_write("CTRL", 1)
        self.model.abort(runs_cut)
        if self.ring is not None:
            self.ring.restart()

    def allow_store(self, address, atom_count=None):
        count = self.cfg["capacity"] if atom_count is None else atom_count
        self.allowed_writes.append((address, address + scenario.store_size(count)))

    def allow_writes(self, address, nbytes):
        """A region the block may write, such as an export region."""
        self.allowed_writes.append((address, address + nbytes))

    def prepare_store(self, address, atom_count):
        self.ram.write(address, bytes([CANARY]) * scenario.store_size(atom_count))
        self.allow_store(address, atom_count)

    def group_buffer(self):
        """A canary-filled region for the 192 bytes of a STORE_GROUPS."""
        address = self.alloc.alloc(image.GROUP_BYTES)
        self.ram.write(address, bytes([CANARY]) * image.GROUP_BYTES)
        self.allow_writes(address, image.GROUP_BYTES)
        return address

    # -------------------------------------------------------------------------
    # Waiting
    # -------------------------------------------------------------------------
    async def wait_irq(self, timeout, level=1):
        """Wait for irq at level, with a watchdog in cycles."""
        start = self.cycle
        irq = self.dut.irq
        while True:
            value = irq.value
            if value.is_resolvable and int(value) == level:
                return self.cycle - start
            remaining = timeout - (self.cycle - start)
            assert remaining > 0, "no irq within %d cycles" % timeout
            await First(irq.value_change, EdgeCount(self.dut.clk, remaining, self.rise_phase))
            await RisingEdge(self.dut.clk)

    async def wait_status(self, predicate, timeout, what):
        start = self.cycle
        while True:
            status = await self.reg("STATUS")
            if predicate(status):
                return self.cycle - start
            assert self.cycle - start < timeout, "%s not done within %d cycles (STATUS 0x%x)" % (
                what, timeout, status)
            await ClockCycles(self.dut.clk, 16)

    async def wait_idle(self, timeout):
        return await self.wait_status(lambda s: not s & (model.STATUS_BUSY | model.STATUS_ABORT_BUSY
                                                         | model.STATUS_SWEEP), timeout, "idle")

    async def wait_fence(self, timeout):
        """Wait for the fence interrupt, check and clear it."""
        cycles = await self.wait_irq(timeout)
        status = await self.reg("IRQ_STATUS")
        assert status == self.model.irq_status, "IRQ_STATUS 0x%x, expected 0x%x" % (status, self.model.irq_status)
        await self.clear_irq(status)
        return cycles

    async def clear_irq(self, bits):
        await self.write_reg("IRQ_STATUS", bits)
        await ClockCycles(self.dut.clk, 2)
        assert int(self.dut.irq.value) == int(self.model.irq), "irq stays high after the clear"

    def step_timeout(self, npairs=0, beats=0, nlists=0):
        """Watchdog in cycles, far above any expected run time."""
        return 20000 + 4 * npairs // self.cfg["pipes"] + 40 * beats + 64 * nlists

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------
    def check_store(self, store):
        count = store.atom_count
        data = self.ram.read(store.address, count * image.RECORD_BYTES)
        forces, overflow, upper = image.parse_records(data, count)
        mismatch = np.flatnonzero(np.any(forces != store.forces, axis=1))
        assert len(mismatch) == 0, "forces differ at %d atoms, first %s: got %s expected %s" % (
            len(mismatch), mismatch[:4].tolist(), forces[mismatch[:4]].tolist(), store.forces[mismatch[:4]].tolist())
        known = store.overflow_known
        bad = np.flatnonzero(np.any((overflow != store.overflow) & known, axis=1))
        assert len(bad) == 0, "overflow bits differ at atoms %s" % bad[:8].tolist()
        assert not np.any(upper), "record bits 255:195 not zero"
        if count % 2:
            gap = self.ram.read(store.address + count * image.RECORD_BYTES, image.RECORD_BYTES)
            assert gap == bytes([CANARY]) * image.RECORD_BYTES, "strobe-low half of the last beat was written"
        energy, virial, spare = image.parse_trailer(self.ram.read(store.trailer_address, image.TRAILER_BYTES))
        assert energy == store.energy, "energy %d, expected %d" % (energy, store.energy)
        assert virial == store.virial, "virial %s, expected %s" % (virial, store.virial)
        assert spare == 0, "trailer bits 511:448 not zero"
        self.trailers.append((store.run_mark, store.energy_start, energy))

    def check_stores(self):
        """Compare every store the model made since the last call, STORE_GROUPS included."""
        stores = self.model.stores[self.checked_stores:]
        for store in stores:
            self.check_store(store)
        self.checked_stores = len(self.model.stores)
        self.check_group_stores()
        return stores

    # -------------------------------------------------------------------------
    # Group sums
    # -------------------------------------------------------------------------
    def read_groups(self, address):
        """The twenty sums at address and the 32 bytes past them, as the block wrote them."""
        return image.parse_group_bytes(self.ram.read(address, image.GROUP_BYTES))

    def check_group_store(self, result):
        """One STORE_GROUPS against the model, then the twenty sums against the energy the same runs added.

        The energy is the model's sum of the pair energies of the runs with
        groups since the last clear and, where those runs are exactly the runs
        between two checked trailers of one energy epoch with energy set, the
        difference of those trailers as the block stored them.
        """
        label = "STORE_GROUPS at 0x%x" % result.address
        if result.cause:
            self.log.info("%s stopped with %s, nothing to compare", label, model.CAUSE_NAMES[result.cause])
            return None
        if not result.known:
            self.log.info("%s follows a run cut by an error, the sums are not predicted", label)
            return None
        sums, spare = self.read_groups(result.address)
        wrong = [s for s in range(image.GROUP_SUMS) if sums[s] != result.sums[s]]
        assert not wrong, "%s: sum %d (group pair %d, %s) is %d, expected %d; %d sums differ" % (
            label, wrong[0], wrong[0] // 2, ("Lennard-Jones", "Coulomb")[wrong[0] % 2], sums[wrong[0]],
            result.sums[wrong[0]], len(wrong))
        assert spare == bytes(len(spare)), "%s: bytes 160 to 191 not zero" % label

        total = numeric.wrap(sum(sums), 64)
        assert total == result.energy_added, "%s: the twenty sums add up to %d, the runs added %d" % (
            label, total, result.energy_added)
        trailer = self.trailer_energy(result)
        if trailer is not None:
            assert total == trailer, "%s: the twenty sums add up to %d, the stored trailers give %d" % (
                label, total, trailer)
        self.group_checks.append((result, trailer is not None))
        return sums

    def trailer_energy(self, result):
        """Energy the block stored for exactly the runs of a group store, or None where no two trailers
        bound them."""
        runs = self.model.runs
        grouped = [k for k in range(result.run_start, result.run_end) if runs[k].registers.groups]
        if not grouped or not all(runs[k].registers.energy for k in grouped):
            return None
        points = [(mark, start, energy) for mark, start, energy in self.trailers]
        points += [(start, start, 0) for start in {start for _, start, _ in self.trailers}]
        for low, epoch, low_energy in points:
            for high, other, high_energy in points:
                if other != epoch or high < low:
                    continue
                energized = [k for k in range(low, high) if runs[k].registers.energy]
                if energized == grouped:
                    return numeric.wrap(high_energy - low_energy, 64)
        return None

    def check_group_stores(self):
        """Every STORE_GROUPS the model made since the last call; returns the sums read back."""
        results = self.model.group_stores[self.checked_groups:]
        self.checked_groups = len(self.model.group_stores)
        return [self.check_group_store(result) for result in results]

    async def store_groups(self, clear=True, timeout=20000):
        """STORE_GROUPS and FENCE, checked against the model; returns the twenty sums read back."""
        address = self.group_buffer()
        await self.submit([image.store_groups(address, clear), image.fence(True)])
        assert self.model.err_cause == 0, "model stopped: %s" % model.CAUSE_NAMES[self.model.err_cause]
        await self.wait_fence(timeout)
        self.check_stores()
        sums, _ = self.read_groups(address)
        return sums

    def read_accumulators(self):
        """Every accumulator row, read by hierarchy from the flop RAMs, as (forces, overflow) by atom.

        The block's state is only read, so this can be called in a stopped
        state that firmware cannot see through STORE_FORCES.
        """
        banks = self.cfg["banks"]
        rows = self.cfg["capacity"] // banks
        forces = np.zeros((banks * rows, 3), dtype=np.int64)
        overflow = np.zeros((banks * rows, 3), dtype=bool)
        for bank in range(banks):
            storage = self.dut.u_scatter.g_bank[bank].u_accum.u_ram.g_flop.mem_reg
            for row in range(rows):
                value = storage[row].value
                assert value.is_resolvable, "accumulator bank %d row %d holds unknown bits" % (bank, row)
                word = value.to_unsigned()
                atom = row * banks + bank
                for axis in range(3):
                    field = word >> (ACCUM_FORCE_BITS * axis) & ((1 << ACCUM_FORCE_BITS) - 1)
                    forces[atom, axis] = field - (field >> (ACCUM_FORCE_BITS - 1) << ACCUM_FORCE_BITS)
                    overflow[atom, axis] = bool(word >> (ACCUM_FLAGS_LSB + axis) & 1)
        return forces, overflow

    def check_write_regions(self):
        for address, strobe in self.write_log:
            low = address + (strobe & -strobe).bit_length() - 1
            high = address + strobe.bit_length()
            self.expect(any(a <= low and high <= b for a, b in self.allowed_writes),
                        "write outside every allowed region at 0x%x" % address)

    async def finish(self):
        self.check_group_stores()
        self.check_write_regions()
        self.grid.finish()
        assert not self.violations, "%d protocol problems, first: %s" % (len(self.violations), self.violations[0])

    # -------------------------------------------------------------------------
    # Steps
    # -------------------------------------------------------------------------
    async def write_inputs(self, box, table_set, lists, slots=None):
        if slots is None:
            slots = scenario.used_slots(self.model.regs["CLASS_MAP"])
        buffers = scenario.write_step_inputs(self.memory, self.alloc, box, table_set, lists, slots)
        self.prepare_store(buffers.store, box.count)
        return buffers

    async def step(self, box, table_set, lists, energy=True, virial=True, slots=None, clear=True, check=True,
                   groups=False, store_groups=False):
        """One whole step: loads, runs, STORE_FORCES and FENCE, checked against the model.

        groups sets the flag on every run, and store_groups adds a STORE_GROUPS
        with the same clear behind the STORE_FORCES.
        """
        buffers = await self.write_inputs(box, table_set, lists, slots)
        await self.set_box(box.box_reg, self.box_tilt(box))
        group_store = self.group_buffer() if store_groups else None
        descs = scenario.step_descriptors(buffers, box.count, box.ntypes, energy, virial, clear, groups=groups,
                                          group_store=group_store)
        npairs = sum(n for _, _, n in buffers.lists)
        start = self.cycle
        placed = await self.submit(descs)
        assert self.model.err_cause == 0, "model stopped: %s" % model.CAUSE_NAMES[self.model.err_cause]
        beats = sum(image.beats(2 * (2 * c + n)) for _, c, n in buffers.lists) + 300 + box.count // 2
        nlists = sum(c for _, c, _ in buffers.lists)
        await self.wait_fence(self.step_timeout(npairs, beats, nlists))
        info = StepInfo(buffers, descs, placed, npairs, self.cycle - start, group_store)
        if check:
            self.check_stores()
            await self.check_registers()
        return info

    async def read_counters(self):
        return {name: await self.reg(name) for name in model.COUNTERS}

    def utilization(self, counters):
        if counters["CNT_RUN"] == 0:
            return 0.0
        return counters["CNT_ISSUE"] / (self.cfg["pipes"] * counters["CNT_RUN"])


async def make_env(dut, build=None, **kwargs):
    if build is None:
        build = module_build(os.environ.get("COCOTB_TEST_MODULES", ""))
    env = VmdEnv(dut, build, **kwargs)
    await env.start()
    return env


# -----------------------------------------------------------------------------
# Water box step
# -----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def water_case(atoms, seed, shape=None):
    """Water box, its half list with some scaled 1-4 pairs, and its tables.

    shape names a skewed box of the model; None gives the orthorhombic box.
    """
    if shape is None:
        box, nlist, table_set = scenario.water_step(atoms, seed)
    else:
        box, nlist, table_set = scenario.water_step(atoms, seed, shape=shape)
    nlist = water.mark_scaled(nlist, np.random.default_rng(seed), 64)
    return box, nlist, table_set


def leading_lists(nlist, pairs):
    """The first i-lists of a list, holding about the given number of pairs."""
    lists = []
    total = 0
    for entry in nlist.lists:
        if total >= pairs:
            break
        lists.append(entry)
        total += len(entry[1])
    return water.NeighborList(lists)


def float_check(box, nlist, table_set, store, log):
    """Accuracy of a stored step against the float64 path."""
    i, j, c = nlist.flatten()
    ref = reference.evaluate(box, i, j, c, reference.Physics(beta=table_set.kernels.beta), scenario.DEFAULT_CUTOFF2)
    forces = store.forces.astype(np.float64) * 2.0 ** -20
    rms = reference.force_rms_error(forces, ref.forces)
    energy = store.energy * 2.0 ** -32
    energy_error = abs(energy - ref.energy) / abs(ref.energy)
    log.info("float64 check: force rms %.2e (target %.0e), energy %.6f vs %.6f kJ/mol, error %.2e (target %.0e)",
             rms, FORCE_RMS_TARGET, energy, ref.energy, energy_error, ENERGY_TARGET)
    assert rms < FORCE_RMS_TARGET, "force rms error %.2e" % rms
    assert energy_error < ENERGY_TARGET, "energy error %.2e" % energy_error


def group_float_check(box, nlist, table_set, sums, log, label="group sums", floor2=0):
    """Each group pair's two sums against float64, over the sum of the magnitudes of its pair energies."""
    i, j, c = nlist.flatten()
    ref = reference.evaluate(box, i, j, c, reference.Physics(beta=table_set.kernels.beta), scenario.DEFAULT_CUTOFF2,
                             floor2)
    worst = 0.0
    for p in range(numeric.GROUP_PAIRS):
        for term, name in enumerate(("Lennard-Jones", "Coulomb")):
            value = sums[image.group_sum_index(p, term)] * 2.0 ** -32
            scale = ref.group_magnitude[p, term]
            if scale == 0.0:
                assert value == 0.0, "%s: group pair %d %s sum %g with no pair energy" % (label, p, name, value)
                continue
            error = abs(value - ref.group_energy[p, term]) / scale
            assert error < GROUP_TARGET, "%s: group pair %d %s sum %.6f, float64 %.6f, error %.2e of %.3f" % (
                label, p, name, value, ref.group_energy[p, term], error, scale)
            worst = max(worst, error)
    log.info("%s: worst group sum error %.2e of the summed magnitudes (target %.0e)", label, worst, GROUP_TARGET)
    return worst


def check_targets(env, label, counters, unapplied=None):
    """Utilization and CNT_GAP_MAX against their targets, which fail the test when missed.

    unapplied maps "utilization" or "gap" to the reason why that target does
    not apply to the run, and such a figure is only printed.
    """
    unapplied = unapplied or {}
    utilization = env.utilization(counters)
    gap = counters["CNT_GAP_MAX"]
    env.log.info("%s: CNT_RUN %d CNT_ISSUE %d utilization %.1f%% (target %.0f%%) CNT_GAP_MAX %d (target %d) "
                 "stalls bank %d empty %d credit %d", label, counters["CNT_RUN"], counters["CNT_ISSUE"],
                 100 * utilization, 100 * UTILIZATION_TARGET, gap, GAP_TARGET,
                 counters["CNT_STALL_BANK"], counters["CNT_STALL_EMPTY"], counters["CNT_STALL_CREDIT"])
    for name, reason in unapplied.items():
        assert name in ("utilization", "gap"), "no target named %s" % name
        env.log.info("%s: %s target not applied, %s", label, name, reason)
    if "utilization" not in unapplied:
        assert utilization >= UTILIZATION_TARGET, "%s: utilization %.1f%%, target at least %.0f%%" % (
            label, 100 * utilization, 100 * UTILIZATION_TARGET)
    if "gap" not in unapplied:
        assert gap <= GAP_TARGET, "%s: CNT_GAP_MAX %d cycles, target at most %d" % (label, gap, GAP_TARGET)
    return utilization


async def water_step(env, atoms, seed, label="step", shape=None):
    """The step test: bit-exact against the model and accurate against float64."""
    box, nlist, table_set = water_case(atoms, seed, shape)
    await env.write_reg("CNT_CTRL", 1)
    wall = time.time()
    info = await env.step(box, table_set, [nlist])
    counters = await env.read_counters()
    store = env.model.stores[-1]
    env.log.info("%s: %d atoms, %d pairs, %d cycles, %.1f s", label, box.count, nlist.npairs, info.cycles,
                 time.time() - wall)
    assert not store.overflow.any(), "overflow bits set in a water box"
    assert store.forces.sum(axis=0).tolist() == [0, 0, 0], "forces do not sum to zero"
    float_check(box, nlist, table_set, store, env.log)
    assert counters["CNT_ISSUE"] == nlist.npairs, "CNT_ISSUE %d for %d pairs" % (counters["CNT_ISSUE"], nlist.npairs)
    check_targets(env, label, counters, {"gap": SINGLE_RUN})
    await env.finish()
    return info, counters


# -----------------------------------------------------------------------------
# List build
# -----------------------------------------------------------------------------
OP_BUILD_LIST      = 0x09
EXCL_FLAG_BIT      = 12
BUILT_FLAG_BIT     = 12
CELL_ADDRESS_LSB   = 128
EXCL_ADDRESS_LSB   = 192
ADDRESS_MASK       = (1 << 64) - 1
CAUSE_LIST_FULL    = 11
LOADED_LIST        = 1 << 2
CELL_BYTES         = 4
EXCL_ROW_WORDS     = 32
EXCL_ROW_BYTES     = 64
LIST_ENTRIES_MAX   = 256
HEADER_CLASS       = 3
WORD_CLASS_LSB     = 14
WORD_ATOM_MASK     = 0x3FFF
BUILD_RATE_TARGET  = 0.70
FILTER_DELTA_STEPS = 11
FILTER_DELTA_UNITS = 5
GRID_SIZE_MASK     = 0x7F
GRID_HOME_MASK     = 0x3F
GRID_NAMES         = ("GRID_SIZE", "GRID_CTRL", "HOME_LO", "HOME_HI", "LIST_CUTOFF2")
BUILD_REGISTERS    = ("RING_HEAD", "COMPLETED", "IRQ_STATUS", "ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI",
                      "LOADED", "ATOM_COUNT", "STATUS", "LIST_NLISTS", "LIST_NPAIRS")


def build_list(address, capacity, cells, excl=None, extra=0):
    """BUILD_LIST descriptor; excl is the exclusion table address, or None for a build without rows."""
    word = image.descriptor(OP_BUILD_LIST, count=capacity, address=address, extra=extra).word
    word |= (cells & ADDRESS_MASK) << CELL_ADDRESS_LSB
    if excl is not None:
        word |= (1 << EXCL_FLAG_BIT) | ((excl & ADDRESS_MASK) << EXCL_ADDRESS_LSB)
    return image.Descriptor(word)


def run_built(energy=True, virial=True, extra=0, groups=False):
    """RUN_PAIRS of the built list."""
    return image.descriptor(image.OP_RUN_PAIRS, energy=energy, virial=virial, extra=(1 << BUILT_FLAG_BIT) | extra,
                            groups=groups)


def cutoff2_register(cutoff_nm):
    """CUTOFF2 or LIST_CUTOFF2 value of a cutoff in nm."""
    return int(round(cutoff_nm * cutoff_nm / tables.AREA_UNIT))


def cutoff_nm(cutoff2):
    return math.sqrt(cutoff2 * tables.AREA_UNIT)


@dataclass(frozen=True)
class Grid:
    size: tuple                          # cells along x, y and z
    reach: int = 1
    periodic: tuple = (True, True, True)
    lo: tuple = (0, 0, 0)
    hi: tuple = None                     # highest home cell per axis; None for the whole grid

    @property
    def home_hi(self):
        return tuple(n - 1 for n in self.size) if self.hi is None else self.hi

    @property
    def cells(self):
        return int(np.prod(self.size))

    def index(self, coords):
        """Cell index of (..., 3) cell coordinates."""
        coords = np.asarray(coords, dtype=np.int64)
        nx, ny, _ = self.size
        return coords[..., 0] + nx * (coords[..., 1] + ny * coords[..., 2])

    def coords(self, index):
        nx, ny, _ = self.size
        return index % nx, index // nx % ny, index // (nx * ny)

    def is_home(self, coords):
        coords = np.asarray(coords, dtype=np.int64)
        inside = np.ones(coords.shape[:-1], dtype=bool)
        for axis in range(3):
            inside &= (coords[..., axis] >= self.lo[axis]) & (coords[..., axis] <= self.home_hi[axis])
        return inside

    def registers(self):
        size = sum((n & GRID_SIZE_MASK) << (8 * axis) for axis, n in enumerate(self.size))
        ctrl = self.reach | sum(int(bool(p)) << (8 + axis) for axis, p in enumerate(self.periodic))
        lo = sum((n & GRID_HOME_MASK) << (8 * axis) for axis, n in enumerate(self.lo))
        hi = sum((n & GRID_HOME_MASK) << (8 * axis) for axis, n in enumerate(self.home_hi))
        return {"GRID_SIZE": size, "GRID_CTRL": ctrl, "HOME_LO": lo, "HOME_HI": hi}


async def set_grid(env, grid, list_cutoff2):
    for name, value in grid.registers().items():
        await env.write_reg(name, value)
    await env.write_reg("LIST_CUTOFF2", list_cutoff2)


# -----------------------------------------------------------------------------
# Cell lists as firmware bins them
# -----------------------------------------------------------------------------
@dataclass
class CellLayout:
    system: water.System                 # atoms in store order
    order: np.ndarray                    # source atom of every store atom
    grid: Grid
    table: np.ndarray                    # (cells, 2) first atom and count
    cell_of: np.ndarray                  # (atoms, 3) grid cell of every store atom

    @property
    def count(self):
        return self.system.count

    @property
    def home(self):
        return self.grid.is_home(self.cell_of)

    def table_image(self):
        words = (self.table[:, 0] & 0xFFFF) | ((self.table[:, 1] & 0xFFFF) << 16)
        return image.pad_beats(np.asarray(words, dtype="<u4").tobytes())


def cell_coords(frac, size):
    """Grid cell of every atom from its box fractions."""
    frac = np.asarray(frac, dtype=np.int64)
    return np.stack([(frac[:, axis] * size[axis]) >> 32 for axis in range(3)], axis=1)


def remap_system(system, order):
    """The system with its atoms in store order; a source atom stored twice keeps its pairs on every copy."""
    order = np.asarray(order, dtype=np.int64)
    copies = {}
    for local, source in enumerate(order.tolist()):
        copies.setdefault(source, []).append(local)

    def remap(pairs):
        out = set()
        for a, b in pairs:
            for la in copies.get(a, ()):
                for lb in copies.get(b, ()):
                    out.add((min(la, lb), max(la, lb)))
        return out

    molecules = [[copies[a][0] for a in mol if a in copies] for mol in system.molecules]
    groups = None if system.groups is None else np.asarray(system.groups)[order]
    return replace(system, frac=system.frac[order], types=system.types[order], charges=system.charges[order],
                   groups=groups,
                   molecules=[m for m in molecules if m], excluded=remap(system.excluded),
                   scaled14=remap(system.scaled14))


def layout_from_members(system, grid, members, cell_order=None):
    """Store order from the source atoms of every cell (members[c]), with the cells placed in cell_order."""
    cell_order = range(grid.cells) if cell_order is None else cell_order
    table = np.zeros((grid.cells, 2), dtype=np.int64)
    parts = []
    coords = []
    first = 0
    for cell in cell_order:
        atoms = np.asarray(members[cell], dtype=np.int64)
        table[cell] = (first, len(atoms))
        parts.append(atoms)
        coords.append(np.tile(np.array(grid.coords(cell), dtype=np.int64), (len(atoms), 1)))
        first += len(atoms)
    placed = set(cell_order)
    for cell in range(grid.cells):
        if cell not in placed:
            table[cell] = (first, 0)
    order = np.concatenate(parts) if parts else np.zeros(0, dtype=np.int64)
    coords = np.concatenate(coords) if coords else np.zeros((0, 3), dtype=np.int64)
    return CellLayout(remap_system(system, order), order, grid, table, coords)


def bin_system(system, grid):
    """Whole-box layout: atoms binned by their fractions, cells stored in index order."""
    flat = grid.index(cell_coords(system.frac, grid.size))
    members = [[] for _ in range(grid.cells)]
    for atom, cell in enumerate(flat.tolist()):
        members[cell].append(atom)
    return layout_from_members(system, grid, members)


def exclusion_words(system, count, extra=None):
    """Exclusion rows from the topology, (count, 32) words; extra maps an atom to words appended to its row."""
    rows = [[] for _ in range(count)]
    for pairs, pair_class in ((system.excluded, numeric.CLASS_EXCLUDED), (system.scaled14, numeric.CLASS_SCALED14)):
        for a, b in sorted(pairs):
            rows[a].append(pair_class << WORD_CLASS_LSB | b)
            rows[b].append(pair_class << WORD_CLASS_LSB | a)
    rows = [sorted(words, key=lambda word: word & WORD_ATOM_MASK) for words in rows]
    for atom, words in (extra or {}).items():
        rows[atom].extend(words)
    table = np.zeros((count, EXCL_ROW_WORDS), dtype=np.int64)
    for atom, words in enumerate(rows):
        if len(words) > EXCL_ROW_WORDS:
            raise ValueError("atom %d names %d partners, a row holds %d" % (atom, len(words), EXCL_ROW_WORDS))
        table[atom, :len(words)] = words
    return table


def random_system(count, box_reg, rng, tilt_reg=(0, 0, 0), centre=None, spread=None):
    """Atoms of random type and charge at random fractions, or in a cube of fractions about centre."""
    if centre is None:
        frac = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.int64)
    else:
        low = np.asarray(centre, dtype=np.float64) - spread / 2
        frac = np.floor(np.mod(low + rng.random((count, 3)) * spread, 1.0) * 2.0 ** 32).astype(np.int64) % (1 << 32)
    c6_unit, c12_unit, c6, c12 = water.quantize_types()
    return water.System(
        box_reg=tuple(box_reg), frac=frac.astype(np.uint32),
        types=rng.integers(0, len(water.TYPE_PARAMS), size=count), charges=rng.integers(-2000, 2000, size=count),
        ntypes=len(water.TYPE_PARAMS), c6_unit=c6_unit, c12_unit=c12_unit, c6=c6, c12=c12,
        tilt_reg=tuple(tilt_reg), shape="ortho" if not any(tilt_reg) else "skewed")


# -----------------------------------------------------------------------------
# Build inputs, run and checks
# -----------------------------------------------------------------------------
@dataclass
class BuildBuffers:
    atoms: int = 0
    cells: int = 0
    excl: int = None
    list: int = 0
    capacity: int = 0
    step: scenario.StepBuffers = None

    @property
    def region(self):
        """Bytes compared after a build: the capacity, rounded up to beats, and one beat past it."""
        return image.BEAT_BYTES * (image.beats(2 * self.capacity) + 1)


def capacity_bound(layout, list_cutoff2):
    """Words that any list of the layout fits in, from float64 pairs well past the list cutoff."""
    i, j = water.find_pairs(layout.system, 1.1 * cutoff_nm(list_cutoff2) + 0.02)
    home = layout.home
    pairs = int(np.count_nonzero(home[i] | home[j]))
    return pairs + 2 * int(np.count_nonzero(home)) * 2 + 64


def write_build_inputs(env, layout, capacity, excl=True, rows=None, table_set=None):
    """Atoms, cell table, exclusion rows and the canary-filled list region; with table_set also tables,
    types and a store buffer."""
    buffers = BuildBuffers(capacity=capacity)
    system = layout.system
    if table_set is not None:
        buffers.step = scenario.write_step_inputs(env.memory, env.alloc, system, table_set, [],
                                                  scenario.used_slots(env.model.regs["CLASS_MAP"]))
        buffers.atoms = buffers.step.atoms
        env.prepare_store(buffers.step.store, system.count)
    else:
        buffers.atoms = scenario.write_atoms(env.memory, env.alloc, system.frac, system.types, system.charges,
                                             system.groups)
    table = layout.table_image()
    buffers.cells = env.alloc.alloc(len(table))
    env.memory.write(buffers.cells, table)
    if excl:
        words = exclusion_words(system, system.count) if rows is None else rows
        data = np.asarray(words, dtype="<u2").tobytes()
        buffers.excl = env.alloc.alloc(len(data))
        env.memory.write(buffers.excl, data)
    buffers.list = env.alloc.alloc(buffers.region, align=4096)
    env.memory.write(buffers.list, bytes([CANARY]) * buffers.region)
    env.allow_writes(buffers.list, 2 * capacity)
    return buffers


def build_descriptor(buffers, extra=0):
    return build_list(buffers.list, buffers.capacity, buffers.cells, buffers.excl, extra)


def build_timeout(env, layout):
    """Watchdog of one build, far above its expected cycles."""
    home = int(np.count_nonzero(layout.home))
    return 40000 + 3 * home * layout.count // env.cfg["banks"] + 32 * home + 8 * layout.grid.cells


def list_words(data):
    return np.frombuffer(bytes(data), dtype="<u2").astype(np.int64)


def check_list_memory(env, buffers):
    """The list region and the beat past it against the model, byte for byte.

    After a write error the words from the failed beat to the end of the
    lists before the stop are left out, because the block may stop writing
    there and the memory decides what a failed beat holds.
    """
    got = env.ram.read(buffers.list, buffers.region)
    want = env.shadow.read(buffers.list, buffers.region)
    records = [b for b in env.model.builds if b.address == buffers.list]
    assert records, "the model ran no build of the list at 0x%x" % buffers.list
    result = records[-1].result
    skip = (0, 0)
    if result is not None and result.write_error_beat is not None:
        skip = (image.BEAT_BYTES * result.write_error_beat, 2 * len(result.words))
    wrong = [k for k in range(0, buffers.region, 2)
             if got[k:k + 2] != want[k:k + 2] and not skip[0] <= k < skip[1]]
    if wrong:
        shown = ["word %d: 0x%s, expected 0x%s" % (k // 2, got[k:k + 2][::-1].hex(), want[k:k + 2][::-1].hex())
                 for k in wrong[:6]]
        raise AssertionError("list at 0x%x differs from the model in %d words (capacity %d): %s" % (
            buffers.list, len(wrong), buffers.capacity, "; ".join(shown)))
    return result


def parse_list(words):
    """NeighborList of built list words; the format is checked on the way."""
    words = np.asarray(words, dtype=np.int64)
    lists = []
    position = 0
    while position < len(words):
        head, count = int(words[position]), int(words[position + 1])
        assert head >> WORD_CLASS_LSB == HEADER_CLASS, "word %d: 0x%04x is not a header" % (position, head)
        assert 1 <= count <= LIST_ENTRIES_MAX, "word %d: list of %d entries" % (position + 1, count)
        entries = words[position + 2:position + 2 + count]
        assert len(entries) == count, "list at word %d runs past the end" % position
        assert not np.any(entries >> WORD_CLASS_LSB == HEADER_CLASS), "header class among the entries"
        lists.append((head & WORD_ATOM_MASK, entries & WORD_ATOM_MASK, entries >> WORD_CLASS_LSB))
        position += 2 + count
    return water.NeighborList(lists)


async def read_built_list(env, buffers):
    """The built list in memory, sized by LIST_NLISTS and LIST_NPAIRS."""
    nlists = await env.reg("LIST_NLISTS")
    npairs = await env.reg("LIST_NPAIRS")
    nwords = 2 * nlists + npairs
    assert nwords <= buffers.capacity, "LIST_NLISTS %d and LIST_NPAIRS %d pass the capacity %d" % (
        nlists, npairs, buffers.capacity)
    nlist = parse_list(list_words(env.ram.read(buffers.list, 2 * nwords)))
    assert nlist.count == nlists and nlist.npairs == npairs, "list holds %d lists and %d pairs" % (
        nlist.count, nlist.npairs)
    return nlist


def pair_offsets(layout, i, j):
    """Cell offsets from i to j with periodic wrap, and whether every axis is within the reach."""
    grid = layout.grid
    delta = layout.cell_of[j] - layout.cell_of[i]
    within = np.ones(len(i), dtype=bool)
    for axis in range(3):
        n = grid.size[axis]
        d = delta[:, axis]
        if grid.periodic[axis]:
            d = np.mod(d, n)
            d = np.where(d <= grid.reach, d, d - n)
        delta[:, axis] = d
        within &= np.abs(d) <= grid.reach
    return delta, within


def candidate_mask(layout, i, j):
    """Whether j is a candidate of i: i home, j in its half shell or later in its own cell."""
    delta, within = pair_offsets(layout, i, j)
    dx, dy, dz = delta[:, 0], delta[:, 1], delta[:, 2]
    forward = (dz > 0) | ((dz == 0) & (dy > 0)) | ((dz == 0) & (dy == 0) & (dx > 0))
    own = (dx == 0) & (dy == 0) & (dz == 0) & (j > i)
    return layout.home[i] & within & (forward | own)


def check_pairs(layout, nlist, list_cutoff2, delta_nm):
    """Every listed pair is a candidate once; every candidate pair within the list cutoff less delta by float64
    is listed. Returns the float64 pair count."""
    i, j, _ = nlist.flatten()
    n = layout.count
    outside = ~candidate_mask(layout, i, j)
    assert not outside.any(), "listed pairs outside the half shells: %s" % (
        list(zip(i[outside][:4].tolist(), j[outside][:4].tolist())))
    keys = np.minimum(i, j) * n + np.maximum(i, j)
    unique, counts = np.unique(keys, return_counts=True)
    assert np.all(counts == 1), "pairs listed twice: %s" % [divmod(int(k), n) for k in unique[counts > 1][:4]]

    a, b = water.find_pairs(layout.system, cutoff_nm(list_cutoff2) - delta_nm)
    expected = candidate_mask(layout, a, b) | candidate_mask(layout, b, a)
    wanted = a[expected] * n + b[expected]
    missing = np.setdiff1d(wanted, keys)
    assert len(missing) == 0, "%d pairs within the list cutoff less delta are not listed, first %s" % (
        len(missing), [divmod(int(k), n) for k in missing[:4]])
    return len(wanted)


def filter_delta_nm(system, list_cutoff2):
    """The specification's bound delta of the filter for the box, 11 x 2^(15 - sh) + 5 in 2^-24 nm, in nm."""
    box6 = tuple(system.box_reg) + tuple(v & 0xFFFFFFFF for v in system.tilt_reg)
    shift = listbuild.filter_setup(box6, list_cutoff2).sh
    return (FILTER_DELTA_STEPS * 2.0 ** (15 - shift) + FILTER_DELTA_UNITS) * tables.LENGTH_UNIT


async def run_build(env, descs, timeout):
    """Hand over a batch ending in a FENCE and wait for it."""
    start = env.cycle
    await env.submit(descs)
    assert env.model.err_cause == 0, "model stopped with %s" % model.CAUSE_NAMES.get(
        env.model.err_cause, env.model.err_cause)
    await env.wait_fence(timeout)
    return env.cycle - start


@dataclass
class BuildStep:
    buffers: BuildBuffers
    nlist: water.NeighborList
    cycles: int
    store: object = None


async def built_step(env, layout, list_cutoff2, table_set=None, capacity=None, excl=True, rows=None,
                     label="build"):
    """BUILD_LIST, checked against the model byte for byte, and with table_set RUN_PAIRS of the built list
    back to back, STORE_FORCES and FENCE."""
    system = layout.system
    if capacity is None:
        capacity = capacity_bound(layout, list_cutoff2)
    buffers = write_build_inputs(env, layout, capacity, excl, rows, table_set)
    await env.set_box(system.box_reg, env.box_tilt(system))
    await set_grid(env, layout.grid, list_cutoff2)
    if table_set is not None:
        descs = scenario.load_descriptors(buffers.step, system.count, system.ntypes)
        descs += [build_descriptor(buffers), run_built(), image.store_forces(buffers.step.store),
                  image.fence(True)]
    else:
        descs = [image.load_atoms(buffers.atoms, system.count), build_descriptor(buffers), image.fence(True)]
    timeout = build_timeout(env, layout)
    if table_set is not None:
        timeout += env.step_timeout(capacity, capacity // 16, capacity // 8)
    cycles = await run_build(env, descs, timeout)
    check_list_memory(env, buffers)
    await env.check_registers(BUILD_REGISTERS)
    nlist = await read_built_list(env, buffers)
    step = BuildStep(buffers, nlist, cycles)
    if table_set is not None:
        stores = env.check_stores()
        assert len(stores) == 1
        step.store = stores[0]
    env.log.info("%s: %d atoms, grid %s R=%d, %d lists, %d pairs, %d cycles", label, system.count,
                 layout.grid.size, layout.grid.reach, nlist.count, nlist.npairs, cycles)
    return step


def host_list(layout, cutoff2, skin=0.03):
    """Host half list of the layout's atoms a little past the force cutoff, with the topology's classes."""
    return water.half_list(layout.system, cutoff_nm(cutoff2), skin=skin)


def same_results(store, other, label):
    """Forces, energy and virial of two model stores bit for bit."""
    wrong = np.flatnonzero(np.any(store.forces != other.forces, axis=1))
    assert len(wrong) == 0, "%s: forces differ at %d atoms, first %s" % (label, len(wrong), wrong[:8].tolist())
    assert store.energy == other.energy, "%s: energy %d and %d" % (label, store.energy, other.energy)
    assert store.virial == other.virial, "%s: virial %s and %s" % (label, store.virial, other.virial)


# -----------------------------------------------------------------------------
# Build rate at the ports
# -----------------------------------------------------------------------------
@dataclass
class BuildMarks:
    first_read: int = None               # cycle of the first cell-table read address
    last_write: int = None               # cycle of the last list data beat
    list_beats: int = 0


async def watch_build(env, cells, cells_bytes, list_low, list_high, marks):
    """Address and data handshakes of the build on m_axi, one sample per cycle."""
    dut = env.dut
    addresses = []
    beats = []
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle = env.cycle
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            address = int(dut.m_axi_araddr.value)
            if marks.first_read is None and cells <= address < cells + cells_bytes:
                marks.first_read = cycle
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            address = int(dut.m_axi_awaddr.value)
            addresses.extend(address + BEAT_BYTES * k for k in range(int(dut.m_axi_awlen.value) + 1))
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            beats.append(cycle)

        # data may run ahead of its address, so beats and addresses pair up in order
        while addresses and beats:
            address = addresses.pop(0)
            beat = beats.pop(0)
            if list_low <= address < list_high:
                marks.last_write = beat
                marks.list_beats += 1


def candidate_count(env, buffers):
    """Candidates of the model's build of a list: every atom of every merged range of every i atom."""
    records = [b for b in env.model.builds if b.address == buffers.list and b.result is not None]
    assert records, "the model ran no build of the list at 0x%x" % buffers.list
    return records[-1].result.candidates


def check_build_rate(env, label, candidates, marks, target=True):
    """Lane slots carrying a candidate, which fail the test below the target where it applies."""
    assert marks.first_read is not None and marks.last_write is not None, "build ports not seen: %s" % marks
    cycles = marks.last_write - marks.first_read + 1
    rate = candidates / (env.cfg["banks"] * cycles)
    env.log.info("%s: %d candidates in %d cycles on %d lanes, build rate %.1f%% (target %.0f%%%s)", label,
                 candidates, cycles, env.cfg["banks"], 100 * rate, 100 * BUILD_RATE_TARGET,
                 "" if target else " for the 4,096-atom box")
    if target:
        assert rate >= BUILD_RATE_TARGET, "%s: build rate %.1f%%, target at least %.0f%%" % (
            label, 100 * rate, 100 * BUILD_RATE_TARGET)
    return rate


# -----------------------------------------------------------------------------
# Build cases
# -----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def water_system(atoms, seed, shape="ortho"):
    return water.water_box(atoms, seed=seed, shape=shape)


@lru_cache(maxsize=None)
def build_tables(cutoff2):
    """Kernel tables of a force cutoff for the water box types."""
    c6_unit, c12_unit, _, _ = water.quantize_types()
    return tables.generate(cutoff2, c6_unit=c6_unit, c12_unit=c12_unit)


def face_widths(system):
    """Distance between opposite faces of the box along each cell axis, in nm."""
    return 1.0 / np.linalg.norm(np.linalg.inv(system.box_matrix_nm), axis=0)


def grid_for(system, list_cutoff_nm, reach, **kwargs):
    """The finest whole-box grid whose cells are at least the list cutoff over the reach across."""
    size = tuple(int(min(64, math.floor(w * reach / list_cutoff_nm))) for w in face_widths(system))
    assert all(n >= 2 * reach + 1 for n in size), "grid %s too coarse for R=%d" % (size, reach)
    return Grid(size, reach, **kwargs)


async def expect_stop(env, descs, cause, failing, timeout=200000):
    """Hand over descs, wait for the error stop, check the report, abort and check again."""
    placed = await env.submit(descs)
    assert env.model.err_cause == cause, "model gives %s, the case wants %s" % (
        model.CAUSE_NAMES.get(env.model.err_cause, env.model.err_cause), model.CAUSE_NAMES.get(cause, cause))
    assert env.model.err_addr == env.ring.address(placed[failing]), "model stops at another descriptor"
    await env.wait_irq(timeout)
    env.expect(env.ram.write_if.outstanding == 0, "stop reported with %d write responses still to come" %
               env.ram.write_if.outstanding)
    await env.wait_status(lambda s: s & model.STATUS_STOPPED, 20000, "stop")
    await env.check_registers(BUILD_REGISTERS)
    await env.clear_irq(model.IRQ_ERROR)
    await env.abort()
    await env.wait_irq(20000)
    await env.wait_status(lambda s: not s & (model.STATUS_ABORT_BUSY | model.STATUS_STOPPED), 20000, "abort")
    await env.check_registers(BUILD_REGISTERS)
    await env.clear_irq(model.IRQ_ABORT)
    env.clear_errors()


# -----------------------------------------------------------------------------
# Charge spreading
# -----------------------------------------------------------------------------
GRID_RMS_TARGET    = 1e-4
SPREAD_RATE_TARGET = 0.95
STEP_EXTRA_TARGET  = 64
SPREAD_GRID_RESET  = 0x02008020


def spread_charges(first, count, extra=0):
    return image.descriptor(spread.OP_SPREAD_CHARGES, count=count, first=first, extra=extra)


def spread_timeout(count):
    """Watchdog of a spread, far above its beats sent at a quarter of the rate."""
    return 20000 + 16 * GRID_BEATS_PER_ATOM * count


def random_atoms(rng, count, charge_range=(-32768, 32767)):
    """Fractions and charges drawn over their whole range; the type is zero."""
    frac = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.int64)
    charges = rng.integers(charge_range[0], charge_range[1] + 1, size=count)
    return frac, charges


async def load_atoms(env, frac, charges, types=None, timeout=40000):
    """LOAD_ATOMS and FENCE; returns the address of the records."""
    count = len(charges)
    types = np.zeros(count, dtype=np.int64) if types is None else types
    address = scenario.write_atoms(env.memory, env.alloc, frac, types, charges)
    await env.submit([image.load_atoms(address, count), image.fence(True)])
    await env.wait_fence(timeout)
    return address


async def set_spread_grid(env, sizes):
    await env.write_reg("SPREAD_GRID", spread.grid_value(*sizes))


async def spread_and_fence(env, ranges, timeout=None):
    """SPREAD_CHARGES of every (first, count) and a FENCE, every beat checked against the model.

    Returns the transfers of the batch. The FENCE must wait for the last
    beat, so no beat may be missing when its interrupt comes.
    """
    mark = len(env.grid.transfers)
    descs = [spread_charges(first, count) for first, count in ranges] + [image.fence(True)]
    await env.submit(descs)
    assert env.model.err_cause == 0, "model stopped with %s" % model.CAUSE_NAMES[env.model.err_cause]
    atoms = sum(count for _, count in ranges)
    await env.wait_fence(timeout or spread_timeout(atoms))
    missing = env.grid.pending()
    assert missing == 0, "FENCE interrupt with %d grid beats still to come" % missing
    return env.grid.transfers[mark:]


async def timed_ring(env, descs, timeout, seed):
    """Hand over a batch ending in a FENCE with irq and wait for it, with the counters cleared before.

    The memory draws its latencies from seed, so two batches that make the
    same requests see the same memory timing. Returns the cycles from the
    start of the doorbell write to the interrupt.
    """
    await env.write_reg("CNT_CTRL", 1)
    env.rng.seed(seed)
    start = env.cycle
    await env.submit(descs)
    assert env.model.err_cause == 0, "model stopped with %s" % model.CAUSE_NAMES[env.model.err_cause]
    submitted = env.cycle
    cycles = await env.wait_fence(timeout)
    return submitted - start + cycles


@dataclass
class SpreadTiming:
    start: int                           # cycle of the doorbell write
    first_beat: int
    last_beat: int
    beats: int

    @property
    def latency(self):
        return self.first_beat - self.start

    @property
    def cycles(self):
        return self.last_beat - self.first_beat + 1

    @property
    def rate(self):
        return self.beats / self.cycles


def spread_timing(start, transfers):
    assert transfers, "no grid beat transferred"
    return SpreadTiming(start, transfers[0].cycle, transfers[-1].cycle, len(transfers))


def check_grid(env, transfers, frac, charges, grid, label):
    """The grid of the beats: the total charge exactly and the float64 accuracy against its target."""
    integer = spread.grid_sum([t.beat for t in transfers], grid)
    total = int(integer.sum())
    wanted = int(np.sum(np.asarray(charges, dtype=np.int64))) * GRID_CHARGE_SCALE
    assert total == wanted, "%s: grid total %d, charges give %d" % (label, total, wanted)
    reference = spread.float_grid(frac, charges, grid)
    difference = integer.astype(np.float64) - reference
    rms = float(np.sqrt(np.mean(difference ** 2)) / np.sqrt(np.mean(reference ** 2)))
    env.log.info("%s: grid %s, relative RMS against float64 %.2e (target %.0e)", label,
                 spread.grid_fields(grid), rms, GRID_RMS_TARGET)
    assert rms < GRID_RMS_TARGET, "%s: grid error %.2e against float64" % (label, rms)
    return rms


def check_spread_rate(env, label, timing, target=True):
    """Beats per cycle from the first beat to the last, which fail the test below the target where it
    applies."""
    env.log.info("%s: %d beats in %d cycles from the first, %.3f beats per cycle, first beat %d cycles after "
                 "the doorbell", label, timing.beats, timing.cycles, timing.rate, timing.latency)
    if target:
        assert timing.rate >= SPREAD_RATE_TARGET, "%s: %.3f beats per cycle, target at least %.2f" % (
            label, timing.rate, SPREAD_RATE_TARGET)
