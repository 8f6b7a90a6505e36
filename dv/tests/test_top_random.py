# =============================================================================
# test_top_random.py : long random rings checked against the model
# =============================================================================

import logging
import random
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import vmd_env
from vmd_model import image, model, numeric, scenario
from vmd_model import system as water

ATOMS         = 512
BOX_SEED      = 61
RUNS_MASK     = 0x30
RUNS_SHIFT    = 4
POLL_CYCLES   = 48
FLOOR2_MAX    = 1 << 18
CUTOFF2_SHORT = 9437184      # 0.75 nm, in the same table octaves as the default

# Normal, excluded and scaled 1-4 classes of the random lists
CLASS_WEIGHTS = (0.8, 0.1, 0.1)

# Run register sets drawn at idle: cutoff, floor cap and class map
REGISTER_SETS = (
    (scenario.DEFAULT_CUTOFF2, 0, scenario.DEFAULT_CLASS_MAP),
    (CUTOFF2_SHORT, FLOOR2_MAX, 0x005F7014),
    (scenario.DEFAULT_CUTOFF2, FLOOR2_MAX, 0x00003015),
    (scenario.DEFAULT_CUTOFF2, 0, 0x00DFB095),
)


def scaled_cubic(cubic):
    return numeric.Cubic(cubic.c0 * 3 // 4, cubic.c1 * 3 // 4, cubic.c2 * 3 // 4, cubic.c3 * 3 // 4, cubic.shift)


def scaled_slot(segments):
    return [numeric.Segment(scaled_cubic(seg.force), scaled_cubic(seg.energy)) for seg in segments]


# -----------------------------------------------------------------------------
# Ring plan
# -----------------------------------------------------------------------------
@dataclass
class Window:
    """Bounds of CNT_ISSUE since the counters were last cleared."""
    low: int = 0
    high: int = 0

    def add(self, low, high=None):
        self.low += low
        self.high += low if high is None else high


class RingPlan:
    """Random descriptors with their inputs, drawn in ring order."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.nprng = np.random.default_rng(seed)
        self.banks = env.cfg["banks"]
        self.box, self.nlist, self.table_set = vmd_env.water_case(ATOMS, BOX_SEED)
        self.count = 0
        self.issue = Window()
        self.since = 0

        # input images: two atom sets, two variants of every slot and three type tables
        memory, alloc = env.memory, env.alloc
        box = self.box
        jitter = self.nprng.integers(-(1 << 16), 1 << 16, size=box.frac.shape)
        moved = (box.frac.astype(np.int64) + jitter) & 0xFFFFFFFF
        self.atom_sets = [scenario.write_atoms(memory, alloc, box.frac, box.types, box.charges),
                          scenario.write_atoms(memory, alloc, moved, box.types, box.charges)]
        self.slots = {}
        for slot in range(8):
            segments = self.table_set.segments(slot)
            self.slots[slot] = [scenario.write_slot(memory, alloc, segments),
                                scenario.write_slot(memory, alloc, scaled_slot(segments))]
        entries = box.type_entries()
        self.type_sets = [
            (scenario.write_types(memory, alloc, entries), box.ntypes),
            (scenario.write_types(memory, alloc, [(c6 * 3 // 4, c12 * 3 // 4) for c6, c12 in entries]), box.ntypes),
            (scenario.write_types(memory, alloc, entries[:image.type_entry_count(2)]), 2),
        ]

    # -------------------------------------------------------------------------
    # Loads
    # -------------------------------------------------------------------------
    def load_atoms(self, count=None):
        self.count = count or self.rng.choice((ATOMS, ATOMS, self.rng.randrange(ATOMS // 2, ATOMS)))
        return image.load_atoms(self.rng.choice(self.atom_sets), self.count)

    def load_table(self, slot=None, variant=None):
        slot = self.rng.randrange(8) if slot is None else slot
        variant = self.rng.randrange(2) if variant is None else variant
        return image.load_table(slot, self.slots[slot][variant])

    def load_types(self, which=None):
        address, ntypes = self.type_sets[self.rng.randrange(3) if which is None else which]
        return image.load_types(address, ntypes)

    def initial_loads(self):
        slots = list(range(8))
        self.rng.shuffle(slots)
        descs = [self.load_atoms(ATOMS)] + [self.load_table(slot, 0) for slot in slots] + [self.load_types(0)]
        return descs + [image.fence(False)]

    # -------------------------------------------------------------------------
    # Lists
    # -------------------------------------------------------------------------
    def classes(self, size):
        return self.nprng.choice(3, size=size, p=CLASS_WEIGHTS).astype(np.int64)

    def water_slice(self, pairs):
        """Shuffled water lists with every index below the loaded count."""
        lists = []
        total = 0
        for k in self.nprng.permutation(len(self.nlist.lists)):
            i, j, c = self.nlist.lists[k]
            if i >= self.count:
                continue
            keep = j < self.count
            if keep.any():
                lists.append((i, j[keep], c[keep]))
                total += int(keep.sum())
            if total >= pairs:
                break
        return water.NeighborList(lists)

    def random_list(self, safe=False):
        """One of the list shapes; safe lists hold no self pair, so they never clamp."""
        rng = self.rng
        shape = rng.choice(("water", "water", "swapped", "empty", "single", "long", "bank", "repeat"))
        if shape == "water":
            nlist = self.water_slice(rng.randrange(200, 2500))
        elif shape == "swapped":
            nlist = water.swap_pairs(self.water_slice(rng.randrange(200, 1500)), self.nprng)
        elif shape == "empty":
            base = water.NeighborList([]) if rng.random() < 0.5 else self.water_slice(rng.randrange(50, 300))
            nlist = water.add_empty_lists(base, self.nprng, rng.randrange(1, 40), self.count)
        elif shape == "single":
            nlist = water.split_lists(self.water_slice(rng.randrange(20, 120)), self.nprng, max_length=1)
        elif shape == "long":
            lists = []
            for _ in range(rng.randrange(1, 4)):
                i = rng.randrange(self.count)
                j = self.nprng.integers(0, self.count, size=rng.randrange(257, 700))
                if safe:
                    j = np.where(j == i, (i + 1) % self.count, j)
                lists.append((i, j, self.classes(len(j))))
            nlist = water.NeighborList(lists)
        elif shape == "bank":
            bank = rng.randrange(self.banks)
            lists = []
            for i, j, c in self.water_slice(rng.randrange(800, 3000)).lists:
                keep = j % self.banks == bank
                lists.append((i, j[keep], c[keep]))
            nlist = water.NeighborList(lists)
        else:
            target = rng.randrange(self.count)
            lists = []
            for i in self.nprng.choice(self.count, size=rng.randrange(8, 40), replace=False).tolist():
                if safe and i == target:
                    continue
                run = rng.randrange(1, 16)
                tail = self.nprng.integers(0, self.count, size=rng.randrange(0, 6))
                if safe:
                    tail = np.where(tail == i, (i + 1) % self.count, tail)
                j = np.concatenate([np.full(run, target), tail]).astype(np.int64)
                lists.append((i, j, self.classes(len(j))))
            nlist = water.NeighborList(lists)
        return shape, nlist

    def run(self, safe=False):
        shape, nlist = self.random_list(safe)
        address, count, npairs = scenario.write_list(self.env.memory, self.env.alloc, nlist)
        energy = self.rng.random() < 0.7
        virial = self.rng.random() < 0.7
        return image.run_pairs(address, count, npairs, energy, virial)

    def store(self, clear=None):
        address = self.env.alloc.alloc(scenario.store_size(self.count))
        self.env.prepare_store(address, self.count)
        return image.store_forces(address, self.rng.random() < 0.6 if clear is None else clear)

    # -------------------------------------------------------------------------
    # Rings
    # -------------------------------------------------------------------------
    def draw(self, length, safe=False, close=True):
        """Random descriptors in ring order, closed by a STORE_FORCES and a FENCE irq=1."""
        descs = []
        for _ in range(length):
            pick = self.rng.random()
            if pick < 0.5:
                descs.append(self.run(safe))
            elif pick < 0.62:
                descs.append(self.store())
            elif pick < 0.77:
                descs.append(image.fence(self.rng.random() < 0.5))
            elif pick < 0.87:
                descs.append(self.load_table())
            elif pick < 0.94:
                descs.append(self.load_types())
            else:
                descs.append(self.load_atoms())
        if close:
            descs += [self.store(), image.fence(True)]
        return descs


def run_pairs_of(descs):
    return sum(d.npairs for d in descs if d.opcode == image.OP_RUN_PAIRS)


# -----------------------------------------------------------------------------
# Hand-over and checks
# -----------------------------------------------------------------------------
async def hand_over(plan, descs, stop_at=None):
    """Doorbells of random chunks with random gaps, most while the block is busy.

    Chunks after the one holding stop_at, whose descriptor the model stops on,
    are not handed over.
    """
    env, rng = plan.env, plan.rng
    placed = []
    while len(placed) < len(descs):
        size = rng.choice((1, 1, 2, 3, 5, 8))
        chunk = descs[len(placed):len(placed) + size]
        await env.wait_ring_room(len(chunk))
        placed += await env.submit(chunk)
        if stop_at is not None and len(placed) > stop_at:
            break
        gap = rng.choice((0, 0, rng.randrange(1, 40), rng.randrange(100, 800)))
        if gap:
            await ClockCycles(env.dut.clk, gap)
    return placed


async def wait_settled(env, done, timeout, what):
    """Poll STATUS until done(status); at most two runs are ever in flight."""
    start = env.cycle
    while True:
        status = await env.reg("STATUS")
        runs = (status & RUNS_MASK) >> RUNS_SHIFT
        assert runs <= 2, "STATUS shows %d runs in flight" % runs
        if done(status):
            return status
        assert env.cycle - start < timeout, "%s not reached within %d cycles (STATUS 0x%x)" % (what, timeout, status)
        await ClockCycles(env.dut.clk, POLL_CYCLES)


def idle(status):
    return not status & (model.STATUS_BUSY | model.STATUS_ABORT_BUSY | model.STATUS_SWEEP)


def timeout_of(env, descs):
    loads = sum(1 for d in descs if d.opcode in (image.OP_LOAD_ATOMS, image.OP_LOAD_TABLE, image.OP_LOAD_TYPES))
    stores = sum(1 for d in descs if d.opcode == image.OP_STORE_FORCES)
    return env.step_timeout(run_pairs_of(descs), 400 * loads + 600 * stores, 64 * len(descs))


async def check_counters(plan, since):
    """Counters against the pairs the model issued and against each other."""
    env = plan.env
    pipes = env.cfg["pipes"]
    counters = await env.read_counters()
    elapsed = env.cycle - since
    issue = counters["CNT_ISSUE"]
    assert plan.issue.low <= issue <= plan.issue.high, "CNT_ISSUE %d, expected %d to %d" % (
        issue, plan.issue.low, plan.issue.high)
    assert counters["CNT_BUSY"] <= elapsed + 16, "CNT_BUSY %d in %d cycles" % (counters["CNT_BUSY"], elapsed)
    assert counters["CNT_RUN"] <= counters["CNT_BUSY"], "CNT_RUN %d above CNT_BUSY %d" % (
        counters["CNT_RUN"], counters["CNT_BUSY"])
    assert issue <= pipes * counters["CNT_RUN"], "CNT_ISSUE %d in %d run cycles" % (issue, counters["CNT_RUN"])
    assert counters["CNT_RUN"] > 0 or plan.issue.low == 0, "CNT_RUN zero after issued pairs"
    assert counters["CNT_GAP_MAX"] <= counters["CNT_BUSY"], "CNT_GAP_MAX %d above CNT_BUSY %d" % (
        counters["CNT_GAP_MAX"], counters["CNT_BUSY"])
    for name in ("CNT_STALL_BANK", "CNT_STALL_EMPTY", "CNT_STALL_CREDIT"):
        assert counters[name] <= pipes * counters["CNT_BUSY"], "%s %d in %d busy cycles" % (
            name, counters[name], counters["CNT_BUSY"])
    env.log.info("counters %s", counters)


async def clear_counters(plan):
    await plan.env.write_reg("CNT_CTRL", 1)
    plan.issue = Window()
    plan.since = plan.env.cycle
    return plan.since


async def close_phase(plan, since):
    """Every store, register and counter against the model, then the interrupt bits cleared."""
    env = plan.env
    env.check_stores()
    await env.check_registers()
    await env.check_reg("RING_TAIL")
    assert int(env.dut.irq.value) == int(env.model.irq), "irq pin differs from the model"
    await check_counters(plan, since)
    if env.model.irq_status:
        await env.clear_irq(env.model.irq_status)


# -----------------------------------------------------------------------------
# Phases
# -----------------------------------------------------------------------------
async def new_registers(plan):
    """Run registers for the next phase, written while the block is idle."""
    env, rng = plan.env, plan.rng
    cutoff2, floor_cap, class_map = rng.choice(REGISTER_SETS)
    await env.write_reg("CUTOFF2", cutoff2)
    await env.write_reg("FLOOR2", rng.randrange(floor_cap + 1))
    await env.write_reg("CLASS_MAP", class_map)


async def safe_registers(plan):
    """Registers under which no water pair clamps, for phases that a stop or abort cuts."""
    env = plan.env
    await env.write_reg("CUTOFF2", scenario.DEFAULT_CUTOFF2)
    await env.write_reg("FLOOR2", 0)
    await env.write_reg("CLASS_MAP", scenario.DEFAULT_CLASS_MAP)


async def normal_phase(plan, length, clear=True):
    env = plan.env
    since = await clear_counters(plan) if clear else plan.since
    descs = plan.draw(length)
    await hand_over(plan, descs)
    assert env.model.err_cause == 0, "model stopped: %s" % model.CAUSE_NAMES[env.model.err_cause]
    plan.issue.add(run_pairs_of(descs))
    status = await wait_settled(env, lambda s: idle(s) or s & model.STATUS_STOPPED, timeout_of(env, descs), "idle")
    if status & model.STATUS_STOPPED:
        cause = await env.reg("ERR_CAUSE")
        address = (await env.reg("ERR_ADDR_HI")) << 32 | await env.reg("ERR_ADDR_LO")
        raise AssertionError("ring stopped with %s at 0x%x" % (model.CAUSE_NAMES.get(cause, cause), address))
    await close_phase(plan, since)
    env.log.info("phase of %d descriptors, %d pairs, done at cycle %d", len(descs), run_pairs_of(descs), env.cycle)


def error_descriptor(plan, kind):
    """A descriptor that stops the ring, and how many of its pairs may issue first."""
    env = plan.env
    if kind == "opcode":
        return image.descriptor(plan.rng.choice((0x00, 0x0C, 0x3F))), 0
    if kind == "reserved":
        return image.Descriptor(image.fence(False).word | (1 << 200)), 0
    if kind == "index":
        nlist = plan.water_slice(plan.rng.randrange(300, 1500))
        i, j, c = nlist.lists[-1]
        j = j.copy()
        j[len(j) // 2] = plan.count
        nlist.lists[-1] = (i, j, c)
        address, count, npairs = scenario.write_list(env.memory, env.alloc, nlist)
        return image.run_pairs(address, count, npairs), npairs
    if kind == "list_read":
        desc = plan.run(safe=True)
        beats = image.beats(2 * (2 * desc.count + desc.npairs))
        beat = desc.address + image.BEAT_BYTES * plan.rng.randrange(max(beats, 1))
        env.inject_read_error(beat, beat + image.BEAT_BYTES, plan.rng.choice((vmd_env.RESP_SLVERR,
                                                                              vmd_env.RESP_DECERR)))
        return desc, desc.npairs
    desc = plan.store()
    record = desc.address + image.BEAT_BYTES * plan.rng.randrange(plan.count // 2)
    env.inject_write_error(record, record + image.BEAT_BYTES, vmd_env.RESP_SLVERR)
    return desc, 0


async def error_phase(plan, kind, length):
    """A random ring with one failing descriptor, the stop it reports and the abort that follows."""
    env = plan.env
    await safe_registers(plan)
    since = await clear_counters(plan)
    descs = plan.draw(plan.rng.randrange(length + 1), safe=True, close=False)
    at = len(descs)
    bad, bad_pairs = error_descriptor(plan, kind)
    descs += [bad, plan.run(safe=True), plan.store(), image.fence(True)]
    placed = await hand_over(plan, descs, stop_at=at)
    env.log.info("%s error at ring index %d: %s", kind, placed[at], ", ".join(
        "%d %s" % (index, image.OPCODE_NAMES.get(desc.opcode, "bad")) for index, desc in zip(placed, descs)))
    assert env.model.err_cause != 0, "the model did not stop on %s" % bad
    assert env.model.err_addr == env.ring.address(placed[at]), "the model stopped before %s" % bad
    # a run after a failing list may have started and issued before the error arrived
    after = descs[at + 1].npairs if bad.opcode == image.OP_RUN_PAIRS and len(placed) > at + 1 else 0
    plan.issue.add(run_pairs_of(descs[:at]), run_pairs_of(descs[:at]) + bad_pairs + after)

    # the stop and its report
    await wait_settled(env, lambda s: s & model.STATUS_STOPPED and not s & RUNS_MASK, timeout_of(env, descs),
                       "error stop")
    env.check_stores()
    for name in ("ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "COMPLETED", "IRQ_STATUS", "STATUS",
                 "FLAGS", "LOADED", "ATOM_COUNT"):
        await env.check_reg(name)
    await check_counters(plan, since)
    # The failing run may stop before it starts, and the run after it may start first, so
    # RUNS_STARTED is held to that range and the model follows the block within it.
    started = await env.reg("RUNS_STARTED")
    if bad.opcode == image.OP_RUN_PAIRS:
        low = env.model.runs_started - 1
        high = env.model.runs_started + int(len(placed) > at + 1)
        assert low <= started <= high, "RUNS_STARTED %d, expected %d to %d" % (started, low, high)
        env.model.runs_started = started
    await env.check_reg("RUNS_STARTED")
    env.log.info("%s error reported at descriptor %d of %d", kind, at, len(descs))
    await abort_and_recover(plan)
    env.clear_errors()


async def abort_and_recover(plan, runs_cut=0, at_once=False):
    """CTRL.ABORT, optionally a new ring handed over while the abort drains."""
    env = plan.env
    await env.abort(runs_cut)
    if at_once:
        return
    await wait_settled(env, idle, 40000, "abort")
    await env.check_registers()
    await env.clear_irq(env.model.irq_status)


async def abort_phase(plan, length):
    """A long run cut by an abort part way, then a new ring at once or after the drain."""
    env, rng = plan.env, plan.rng
    await safe_registers(plan)
    since = await clear_counters(plan)
    nlist = plan.water_slice(rng.randrange(5000, 9000))
    address, count, npairs = scenario.write_list(env.memory, env.alloc, nlist)
    descs = [image.run_pairs(address, count, npairs), plan.store(), image.fence(True)]
    await env.wait_ring_room(len(descs))
    await env.submit(descs, model_stop=0)
    fraction = rng.uniform(0.05, 0.7)
    start = env.cycle
    while True:
        issued = await env.reg("CNT_ISSUE")
        if issued >= fraction * npairs:
            break
        assert env.cycle - start < env.step_timeout(npairs), "the run did not progress (CNT_ISSUE %d)" % issued
        await ClockCycles(env.dut.clk, 16)
    assert issued < npairs, "the run ended before the abort"
    plan.issue.add(issued, npairs)
    at_once = rng.random() < 0.5
    env.log.info("abort after %d of %d pairs, new ring %s", issued, npairs, "at once" if at_once else "after")
    await abort_and_recover(plan, runs_cut=1, at_once=at_once)
    if at_once:
        await normal_phase(plan, length, clear=False)
    else:
        await check_counters(plan, since)


# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
async def random_ring(dut, seed, phases):
    # SEED, 1 by default, moves every case to fresh draws
    seed += 1000 * (cocotb.RANDOM_SEED - 1)
    env = await vmd_env.make_env(dut, seed=seed, backpressure=random.Random(seed).uniform(0.1, 0.35))
    for channel in (env.axil.write_if, env.axil.read_if):
        channel.log.setLevel(logging.WARNING)
    plan = RingPlan(env, seed)
    await env.set_box(plan.box.box_reg)
    await env.setup_ring(size=plan.rng.choice((16, 32, 64)))
    since = await clear_counters(plan)
    loads = plan.initial_loads()
    await hand_over(plan, loads + [image.fence(True)])
    await wait_settled(env, idle, timeout_of(env, loads), "initial loads")
    await close_phase(plan, since)
    for phase in phases:
        kind, length = phase
        if kind == "normal":
            await new_registers(plan)
            await normal_phase(plan, length)
        elif kind == "abort":
            await abort_phase(plan, length)
        else:
            await error_phase(plan, kind, length)
    await env.finish()


@cocotb.test()
async def ring_plain(dut):
    """Random rings with reloads, stores and fences, doorbells while busy."""
    await random_ring(dut, 101, [("normal", 12), ("normal", 16), ("normal", 10)])


@cocotb.test()
async def ring_with_errors(dut):
    """Random rings, each cut by a failing descriptor, then an abort and a new ring."""
    await random_ring(dut, 102, [("opcode", 8), ("index", 10), ("normal", 6), ("list_read", 10),
                                 ("store_write", 6), ("reserved", 4), ("normal", 6)])


@cocotb.test()
async def ring_with_aborts(dut):
    """Random rings with aborts in the middle of a run, some followed by a doorbell at once."""
    await random_ring(dut, 103, [("normal", 8), ("abort", 10), ("abort", 8), ("normal", 6)])
