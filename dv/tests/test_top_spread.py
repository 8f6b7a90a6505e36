# =============================================================================
# test_top_spread.py : charge spreading corners, checks, order and aborts
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

import vmd_env
from vmd_env import Grid, spread_charges
from vmd_model import image, model, scenario, spread
from vmd_model import system as water

FRACTION_MAX   = (1 << 32) - 1
T_SMALL        = 2358                # just below t = 0.036
T_HALF         = 1 << 15
CORNER_GRIDS   = ((8, 8, 8), (512, 512, 512), (13, 8, 512), (512, 13, 8), (8, 512, 13), (13, 17, 9))
CORNER_CHARGES = (1, -1, -32768, 32767, 0)
BAD_OPCODE     = 0x3F
LONG_STALL     = 4000
WATER_ATOMS    = 512
WATER_PAIRS    = 16000
BUILD_ATOMS    = 768
BUILD_SEED     = 11
BUILD_CUTOFF   = 0.48
RING_SEED      = 613
BUSY_BANK      = 5
BUSY_PAIRS     = 3000
CLOSING        = spread.Beat.closing()


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def fraction_at(g, t, k):
    """The smallest fraction whose grid index is g and spline argument T is t on an axis of k points."""
    return -(-((g << 32) + (t << 16)) // k)


def axis_corners(k):
    """0, 2^32 - 1, T exactly 0 in the middle and at the top, T below 0.036 and T either side of one half."""
    middle = k // 2
    values = [0, FRACTION_MAX, fraction_at(middle, 0, k), fraction_at(k - 1, 0, k), fraction_at(middle, T_SMALL, k),
              fraction_at(middle, T_HALF - 1, k), fraction_at(middle, T_HALF, k)]
    for value, t in zip(values[2:], (0, 0, T_SMALL, T_HALF - 1, T_HALF)):
        assert spread.axis(value, k)[1] == t, "fraction 0x%08x misses T %d at K %d" % (value, t, k)
    return values


def corner_atoms(sizes, rng):
    """Each corner fraction on one axis with the others random, and on all axes at once, with every corner
    charge."""
    positions = []
    for axis in range(3):
        for value in axis_corners(sizes[axis]):
            position = rng.integers(0, 1 << 32, size=3, dtype=np.int64)
            position[axis] = value
            positions.append(position)
    corners = [axis_corners(k) for k in sizes]
    for pick in (0, 1, 2, 4):
        positions.append(np.array([corners[axis][pick] for axis in range(3)], dtype=np.int64))
    frac = np.repeat(np.array(positions, dtype=np.int64), len(CORNER_CHARGES), axis=0)
    charges = np.tile(np.array(CORNER_CHARGES, dtype=np.int64), len(positions))
    return frac, charges


def atom_beats(transfers, atom):
    return [t.beat for t in transfers[vmd_env.GRID_BEATS_PER_ATOM * atom:vmd_env.GRID_BEATS_PER_ATOM * (atom + 1)]]


async def random_atoms_loaded(env, count, seed_offset=0):
    rng = np.random.default_rng(env.seed + seed_offset)
    frac, charges = vmd_env.random_atoms(rng, count)
    await vmd_env.load_atoms(env, frac, charges)
    return frac, charges


async def water_loaded(env, seed, pairs=None):
    """Water box loaded with tables and types, and its list written; pairs limits the list."""
    box, nlist, table_set = vmd_env.water_case(WATER_ATOMS, seed)
    if pairs is not None:
        nlist = vmd_env.leading_lists(nlist, pairs)
    buffers = await env.write_inputs(box, table_set, [nlist])
    await env.set_box(box.box_reg)
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)
    return box, nlist, buffers


async def wait_reg(env, name, predicate, timeout):
    """Poll a register until predicate holds; returns the cycle of the read that saw it."""
    start = env.cycle
    while True:
        value = await env.reg(name)
        if predicate(value):
            return env.cycle
        assert env.cycle - start < timeout, "%s stays at %d" % (name, value)
        await ClockCycles(env.dut.clk, 8)


async def watch_reads(env, low, high, seen):
    """Cycle of every read address handshake into [low, high)."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            if low <= int(dut.m_axi_araddr.value) < high:
                seen.append(env.cycle)


async def finish_abort(env, timeout=20000):
    await env.wait_status(lambda s: not s & model.STATUS_ABORT_BUSY, timeout, "abort")
    status = await env.reg("IRQ_STATUS")
    assert status & model.IRQ_ABORT, "IRQ_STATUS 0x%x without the abort bit" % status
    await env.clear_irq(model.IRQ_ABORT)
    env.grid.settle_abort()


async def recover_from_stop(env):
    """The stop report against the model, then an abort back to idle."""
    await env.wait_status(lambda s: s & model.STATUS_STOPPED, 20000, "stop")
    await env.check_registers()
    await env.clear_irq(model.IRQ_ERROR)
    await env.abort()
    await env.wait_irq(20000)
    await finish_abort(env)
    await env.check_registers()


async def stop_case(env, label, desc, cause, sizes=None):
    """One descriptor that stops the ring with cause and sends no beat."""
    if sizes is not None:
        await vmd_env.set_spread_grid(env, sizes)
    mark = len(env.grid.transfers)
    await vmd_env.expect_stop(env, [desc], cause, 0)
    assert len(env.grid.transfers) == mark, "%s: %d grid beats sent" % (label, len(env.grid.transfers) - mark)
    if sizes is not None:
        await env.write_reg("SPREAD_GRID", vmd_env.SPREAD_GRID_RESET)
    env.log.info("%s: stopped with %s, no beat sent", label, model.CAUSE_NAMES[cause])


def closing_beats(transfers):
    return [k for k, t in enumerate(transfers) if t.beat.abort]


# -----------------------------------------------------------------------------
# Arithmetic corners
# -----------------------------------------------------------------------------
@cocotb.test()
async def corner_fractions_and_grids(dut):
    """Fractions 0 and 2^32 - 1, T exactly 0, T below 0.036 and about one half on every axis, with charges 1,
    -1, -32,768, 32,767 and 0, on grids of 8, 512 and sizes that are not multiples of 4."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    env.log.info("corners: %s", env.grid.random_ready())
    rng = np.random.default_rng(env.seed)
    sets = [corner_atoms(sizes, rng) for sizes in CORNER_GRIDS]
    frac = np.concatenate([f for f, _ in sets])
    charges = np.concatenate([q for _, q in sets])
    await vmd_env.load_atoms(env, frac, charges)

    first = 0
    for sizes, (_, set_charges) in zip(CORNER_GRIDS, sets):
        await vmd_env.set_spread_grid(env, sizes)
        transfers = await vmd_env.spread_and_fence(env, [(first, len(set_charges))])
        grid = spread.grid_sum([t.beat for t in transfers], spread.grid_value(*sizes))
        assert int(grid.sum()) == int(set_charges.sum()) * vmd_env.GRID_CHARGE_SCALE, "grid %s: total %d" % (
            sizes, int(grid.sum()))
        env.log.info("grid %s: %d corner atoms spread", sizes, len(set_charges))
        first += len(set_charges)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def charges_and_negation(dut):
    """Atoms of charge q and -q at one position give negated values; charge 0 gives zeros."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    env.log.info("charges: %s", env.grid.random_ready())
    rng = np.random.default_rng(env.seed)
    magnitudes = np.concatenate([[1, 32767, 16384], rng.integers(1, 32768, size=29)])
    positions = rng.integers(0, 1 << 32, size=(len(magnitudes), 3), dtype=np.int64)
    frac = np.concatenate([np.repeat(positions, 2, axis=0), positions[:2], positions[:2]])
    charges = np.concatenate([np.ravel(np.column_stack([magnitudes, -magnitudes])), [0, 0], [-32768, -32768]])
    await vmd_env.load_atoms(env, frac, charges)
    await vmd_env.set_spread_grid(env, (13, 17, 9))

    transfers = await vmd_env.spread_and_fence(env, [(0, len(charges))])
    for pair in range(len(magnitudes)):
        for plus, minus in zip(atom_beats(transfers, 2 * pair), atom_beats(transfers, 2 * pair + 1)):
            assert minus.user == plus.user, "atom %d: tuser 0x%x, its negation 0x%x" % (2 * pair, plus.user,
                                                                                     minus.user)
            assert minus.values() == [-v for v in plus.values()], "charge -%d does not negate charge %d" % (
                magnitudes[pair], magnitudes[pair])
    zero = 2 * len(magnitudes)
    for atom in (zero, zero + 1):
        assert all(beat.data == 0 for beat in atom_beats(transfers, atom)), "charge 0 gives nonzero values"
    await env.finish()


@cocotb.test()
async def one_atom_last_atom_and_limit(dut):
    """One atom, the last atom, a range ending at ATOM_COUNT and every atom, each ending in its own tlast."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    env.log.info("ranges: %s", env.grid.random_ready())
    count = 100
    await random_atoms_loaded(env, count)
    ranges = [(0, 1), (count - 1, 1), (37, count - 37), (0, count)]
    transfers = await vmd_env.spread_and_fence(env, ranges)

    ends = np.cumsum([vmd_env.GRID_BEATS_PER_ATOM * n for _, n in ranges]) - 1
    lasts = [k for k, t in enumerate(transfers) if t.beat.last]
    assert lasts == ends.tolist(), "tlast on beats %s, expected %s" % (lasts, ends.tolist())
    await env.check_registers()
    await env.finish()


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
@cocotb.test()
async def checks_stop_without_beats(dut):
    """Every refused SPREAD_CHARGES reports its cause and address and sends nothing."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    env.log.info("checks: %s", env.grid.random_ready())
    rng = np.random.default_rng(env.seed)
    count = 64

    # ATOM_COUNT is zero before any load, so RANGE ranks first
    await stop_case(env, "nothing loaded", spread_charges(0, 1), model.CAUSE_RANGE)

    # a load cut by a read error sets ATOM_COUNT and leaves the atoms not loaded
    frac, charges = vmd_env.random_atoms(rng, count)
    address = scenario.write_atoms(env.memory, env.alloc, frac, np.zeros(count, dtype=np.int64), charges)
    env.inject_read_error(address, address + image.ATOM_BYTES * count)
    await vmd_env.expect_stop(env, [image.load_atoms(address, count)], model.CAUSE_AXI_READ, 0)
    await stop_case(env, "atoms not loaded", spread_charges(0, count), model.CAUSE_NOT_LOADED)
    await stop_case(env, "count zero, atoms not loaded", spread_charges(0, 0), model.CAUSE_RANGE)

    await vmd_env.load_atoms(env, frac, charges)
    cases = [
        ("first + count past 2^32", spread_charges((1 << 32) - 16, 32), None),
        ("first 1 with count 2^32 - 1", spread_charges(1, (1 << 32) - 1), None),
        ("count zero", spread_charges(0, 0), None),
        ("first at ATOM_COUNT", spread_charges(count, 1), None),
        ("one atom past ATOM_COUNT", spread_charges(count - 4, 5), None),
        ("Kx 7", spread_charges(0, count), (7, 32, 32)),
        ("Ky 7", spread_charges(0, count), (32, 7, 32)),
        ("Kz 7", spread_charges(0, count), (32, 32, 7)),
        ("Kx 513", spread_charges(0, count), (513, 32, 32)),
        ("Ky 513", spread_charges(0, count), (32, 513, 32)),
        ("Kz 513", spread_charges(0, count), (32, 32, 513)),
    ]
    for label, desc, sizes in cases:
        await stop_case(env, label, desc, model.CAUSE_RANGE, sizes)
    for bit in (8, 12, 64, 127, 160, 255):
        await stop_case(env, "reserved bit %d" % bit, spread_charges(0, count, extra=1 << bit), model.CAUSE_RESERVED)
    await stop_case(env, "reserved bit and count zero", spread_charges(0, 0, extra=1 << 100), model.CAUSE_RESERVED)

    # the block still spreads after the stops
    await vmd_env.spread_and_fence(env, [(0, count)])
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def spread_grid_register(dut):
    """SPREAD_GRID reset value, byte strobes and reserved bits; sampled when a SPREAD_CHARGES is taken."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    rng = np.random.default_rng(env.seed)
    assert await env.check_reg("SPREAD_GRID") == vmd_env.SPREAD_GRID_RESET
    assert await env.reg("SPREAD_STALL") == 0
    await env.write_reg("SPREAD_STALL", 0xFFFFFFFF)
    assert await env.reg("SPREAD_STALL") == 0, "SPREAD_STALL took a write"

    await env.write_reg("SPREAD_GRID", 0xFFFFFFFF)
    assert await env.check_reg("SPREAD_GRID") == 0x3FFFFFFF, "SPREAD_GRID bits 31:30 do not read zero"
    for value in (0, int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32))):
        await env.write_reg("SPREAD_GRID", value)
        await env.check_reg("SPREAD_GRID")
    for strobe in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0xE, 0x7):
        await env.write_reg("SPREAD_GRID", int(rng.integers(0, 1 << 32)), strobe=strobe)
        await env.check_reg("SPREAD_GRID")

    # a write after the take leaves the spread on its sampled grid
    count = 32
    await random_atoms_loaded(env, count)
    await vmd_env.set_spread_grid(env, (16, 24, 40))
    env.grid.ready_low()
    mark = len(env.grid.transfers)
    await env.submit([spread_charges(0, count), image.fence(True)])
    await env.grid.wait_presented(4000)
    await vmd_env.set_spread_grid(env, (9, 10, 11))
    env.log.info("grid: %s after the write", env.grid.random_ready())
    env.grid.ready_random(0.5)
    await env.wait_fence(vmd_env.spread_timeout(count))
    assert len(env.grid.transfers) - mark == vmd_env.GRID_BEATS_PER_ATOM * count
    transfers = await vmd_env.spread_and_fence(env, [(0, count)])
    assert all(t.beat.index[0] < 9 for t in transfers), "the next spread did not take the new grid"
    await env.check_registers()
    await env.finish()


# -----------------------------------------------------------------------------
# Backpressure and order
# -----------------------------------------------------------------------------
@cocotb.test()
async def tready_low_for_long(dut):
    """tready held low for thousands of cycles: no beat, no FENCE interrupt, SPREAD_STALL counts every cycle."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    count = 64
    await random_atoms_loaded(env, count)
    env.grid.ready_low()
    await env.write_reg("CNT_CTRL", 1)
    stalls = env.grid.stalls
    mark = len(env.grid.transfers)
    await env.submit([spread_charges(0, count), image.fence(True)])
    await env.grid.wait_presented(4000)
    await ClockCycles(dut.clk, LONG_STALL)

    assert len(env.grid.transfers) == mark, "beats transferred with tready low"
    assert int(dut.irq.value) == 0, "FENCE interrupt while the beats wait"
    assert (await env.reg("STATUS")) & model.STATUS_BUSY, "STATUS.BUSY clear while the beats wait"
    before = env.grid.stalls - stalls
    counted = await env.reg("SPREAD_STALL")
    after = env.grid.stalls - stalls
    assert before - 2 <= counted <= after, "SPREAD_STALL %d while %d to %d cycles waited" % (counted, before, after)

    env.grid.ready_random(0.5)
    await env.wait_fence(vmd_env.spread_timeout(count))
    assert env.grid.pending() == 0
    waited = env.grid.stalls - stalls
    assert await env.reg("SPREAD_STALL") == waited, "SPREAD_STALL differs from the %d cycles seen" % waited
    env.log.info("tready low: SPREAD_STALL %d after %d cycles held low", waited, LONG_STALL)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def two_spreads_then_run(dut):
    """Two SPREAD_CHARGES held by tready low do not hold up the RUN_PAIRS behind them."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    box, _, buffers = await water_loaded(env, 41, WATER_PAIRS)
    address, count, npairs = buffers.lists[0]
    half = box.count // 2
    env.grid.ready_low()
    await env.write_reg("CNT_CTRL", 1)
    mark = len(env.grid.transfers)
    start = env.cycle
    await env.submit([spread_charges(0, half), spread_charges(half, box.count - half),
                      image.run_pairs(address, count, npairs), image.store_forces(buffers.store), image.fence(True)])
    started = await wait_reg(env, "RUNS_STARTED", lambda v: v == 1, 20000)
    issued = await wait_reg(env, "CNT_ISSUE", lambda v: v == npairs, env.step_timeout(npairs))
    assert len(env.grid.transfers) == mark, "beats transferred with tready low"
    env.log.info("two spreads held: run started by cycle %d and issued its %d pairs by cycle %d after the doorbell",
                 started - start, npairs, issued - start)

    env.log.info("release: %s", env.grid.random_ready())
    await env.wait_fence(env.step_timeout(npairs) + vmd_env.spread_timeout(box.count))
    env.check_stores()
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def third_spread_waits(dut):
    """A third SPREAD_CHARGES waits while two are held, and the RUN_PAIRS behind it is not taken."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    box, _, buffers = await water_loaded(env, 42, WATER_PAIRS)
    address, count, npairs = buffers.lists[0]
    part = box.count // 4
    env.grid.ready_low()
    runs = await env.reg("RUNS_STARTED")
    mark = len(env.grid.transfers)
    placed = await env.submit([spread_charges(0, part), spread_charges(part, part), spread_charges(2 * part, part),
                               image.run_pairs(address, count, npairs), image.store_forces(buffers.store),
                               image.fence(True)])
    await env.grid.wait_presented(4000)
    await ClockCycles(dut.clk, 3000)
    head = await env.reg("RING_HEAD")
    assert head == placed[2], "RING_HEAD %d with two spreads held, expected %d" % (head, placed[2])
    assert await env.reg("RUNS_STARTED") == runs, "the run behind the third spread started"

    env.log.info("release: %s", env.grid.random_ready())
    await env.wait_fence(env.step_timeout(npairs) + vmd_env.spread_timeout(3 * part))
    assert len(env.grid.transfers) - mark == vmd_env.GRID_BEATS_PER_ATOM * 3 * part
    env.check_stores()
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def load_atoms_and_fence_wait_for_spread(dut):
    """LOAD_ATOMS and FENCE after SPREAD_CHARGES wait for its last beat; the spread sees the old atoms."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    rng = np.random.default_rng(env.seed + 1)
    await random_atoms_loaded(env, 128)
    new_frac, new_charges = vmd_env.random_atoms(rng, 96)
    new_address = scenario.write_atoms(env.memory, env.alloc, new_frac, np.zeros(96, dtype=np.int64), new_charges)
    reads = []
    watcher = cocotb.start_soon(watch_reads(env, new_address, new_address + image.ATOM_BYTES * 96, reads))
    env.grid.ready_low()
    mark = len(env.grid.transfers)
    placed = await env.submit([spread_charges(0, 128), image.load_atoms(new_address, 96), spread_charges(0, 96),
                               image.fence(True)])
    await env.grid.wait_presented(4000)
    await ClockCycles(dut.clk, 2000)
    assert int(dut.irq.value) == 0, "FENCE interrupt before the beats were taken"
    assert await env.reg("ATOM_COUNT") == 128, "LOAD_ATOMS started before the spread's last beat"
    assert await env.reg("RING_HEAD") == placed[1]
    assert not reads, "the new atoms were read before the spread's last beat"

    env.log.info("release: %s", env.grid.random_ready())
    await env.wait_fence(vmd_env.spread_timeout(224))
    watcher.cancel()
    first_done = next(t.cycle for t in env.grid.transfers[mark:] if t.beat.last)
    assert reads and reads[0] > first_done, "atoms read at cycle %s, spread done at %d" % (reads[:1], first_done)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def build_list_waits_for_spread(dut):
    """BUILD_LIST after SPREAD_CHARGES reads no cell before the spread's last beat, then builds the model's list."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    layout = vmd_env.bin_system(vmd_env.water_system(BUILD_ATOMS, BUILD_SEED), Grid((4, 4, 4), 1))
    list_cutoff2 = vmd_env.cutoff2_register(BUILD_CUTOFF)
    capacity = vmd_env.capacity_bound(layout, list_cutoff2)
    buffers = vmd_env.write_build_inputs(env, layout, capacity)
    await env.set_box(layout.system.box_reg, env.box_tilt(layout.system))
    await vmd_env.set_grid(env, layout.grid, list_cutoff2)
    await env.submit([image.load_atoms(buffers.atoms, layout.count), image.fence(True)])
    await env.wait_fence(40000)

    reads = []
    watcher = cocotb.start_soon(watch_reads(env, buffers.cells, buffers.cells + vmd_env.CELL_BYTES *
                                            layout.grid.cells, reads))
    env.grid.ready_low()
    mark = len(env.grid.transfers)
    placed = await env.submit([spread_charges(0, layout.count), vmd_env.build_descriptor(buffers),
                               image.fence(True)])
    await env.grid.wait_presented(4000)
    await ClockCycles(dut.clk, 2000)
    assert not reads, "the cell table was read before the spread's last beat"
    assert await env.reg("RING_HEAD") == placed[1]

    env.grid.ready_random(0.8)
    await env.wait_fence(vmd_env.build_timeout(env, layout) + vmd_env.spread_timeout(layout.count))
    watcher.cancel()
    done = next(t.cycle for t in env.grid.transfers[mark:] if t.beat.last)
    assert reads and reads[0] > done, "cell table read at cycle %s, spread done at %d" % (reads[:1], done)
    vmd_env.check_list_memory(env, buffers)
    await env.check_registers(vmd_env.BUILD_REGISTERS)
    await env.finish()


@cocotb.test()
async def run_spread_run_gap(dut):
    """RUN_PAIRS, SPREAD_CHARGES, RUN_PAIRS with an earlier spread still sending: at most 64 idle cycles between
    the runs."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    box, nlist, buffers = await water_loaded(env, 43)
    rng = np.random.default_rng(env.seed)
    parts = water.split_for_runs(water.shuffle_lists(nlist, rng), 4)[:2]
    runs = []
    for part in parts:
        address, count, npairs = scenario.write_list(env.memory, env.alloc, part)
        runs.append(image.run_pairs(address, count, npairs))
    npairs = sum(part.npairs for part in parts)
    env.grid.ready_random(0.5)
    await env.write_reg("CNT_CTRL", 1)
    await env.submit([spread_charges(0, box.count), runs[0], spread_charges(0, box.count), runs[1],
                      image.store_forces(buffers.store), image.fence(True)])
    await env.wait_fence(env.step_timeout(npairs, npairs // 16) + vmd_env.spread_timeout(2 * box.count))
    counters = await env.read_counters()
    env.check_stores()
    env.log.info("run, spread, run: CNT_GAP_MAX %d (at most %d), CNT_ISSUE %d", counters["CNT_GAP_MAX"],
                 vmd_env.GAP_TARGET, counters["CNT_ISSUE"])
    assert counters["CNT_ISSUE"] == npairs
    assert counters["CNT_GAP_MAX"] <= vmd_env.GAP_TARGET, "CNT_GAP_MAX %d between the runs, target at most %d" % (
        counters["CNT_GAP_MAX"], vmd_env.GAP_TARGET)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def error_stop_after_spread(dut):
    """A bad descriptor behind a spread held by tready: the whole spread arrives, then the error is reported."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    count = 256
    await random_atoms_loaded(env, count)
    env.grid.ready_low()
    mark = len(env.grid.transfers)
    placed = await env.submit([spread_charges(0, count), image.descriptor(BAD_OPCODE), image.fence(True)])
    assert env.model.err_cause == model.CAUSE_BAD_OPCODE
    assert env.model.err_addr == env.ring.address(placed[1])
    await env.grid.wait_presented(4000)
    await ClockCycles(dut.clk, 1500)
    assert int(dut.irq.value) == 0, "error reported while the spread waits on tready"
    assert await env.reg("ERR_CAUSE") == 0
    assert not (await env.reg("STATUS")) & model.STATUS_STOPPED

    env.log.info("release: %s", env.grid.random_ready())
    await env.wait_irq(vmd_env.spread_timeout(count))
    reported = env.cycle
    assert env.grid.pending() == 0, "error reported with %d grid beats still to come" % env.grid.pending()
    last = env.grid.transfers[-1].cycle
    assert len(env.grid.transfers) - mark == vmd_env.GRID_BEATS_PER_ATOM * count and reported > last
    env.log.info("error after spread: reported %d cycles after the last beat", reported - last)
    await recover_from_stop(env)
    await env.finish()


@cocotb.test()
async def one_bank_busy(dut):
    """A spread of one atom in the bank that every j of a run reads: the run's results and counters are those
    without the spread."""
    env = await vmd_env.make_env(dut, backpressure=0, grid_patterns=True)
    banks = env.cfg["banks"]
    box, nlist, table_set = vmd_env.water_case(WATER_ATOMS, 44)
    lists = [(i, j[j % banks == BUSY_BANK], c[j % banks == BUSY_BANK]) for i, j, c in nlist.lists]
    busy = vmd_env.leading_lists(water.NeighborList([entry for entry in lists if len(entry[1])]), BUSY_PAIRS)
    buffers = await env.write_inputs(box, table_set, [busy])
    await env.set_box(box.box_reg)
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)
    address, count, npairs = buffers.lists[0]
    atom = BUSY_BANK + 3 * banks
    env.log.info("one bank busy: %s", env.grid.random_ready())

    results = []
    for second in (image.fence(False), spread_charges(atom, 1)):
        await env.write_reg("CNT_CTRL", 1)
        env.rng.seed(RING_SEED)
        await env.submit([image.run_pairs(address, count, npairs)])
        await wait_reg(env, "CNT_ISSUE", lambda v: v >= npairs // 4, env.step_timeout(npairs))
        mark = len(env.grid.transfers)
        start = env.cycle
        await env.submit([second, image.store_forces(buffers.store), image.fence(True)])
        await env.wait_fence(env.step_timeout(npairs, 200))
        counters = await env.read_counters()
        results.append((counters, env.check_stores()[-1], env.grid.transfers[mark:], start))

    (alone, alone_store, _, _), (beside, beside_store, transfers, start) = results
    vmd_env.same_results(alone_store, beside_store, "run beside a spread in its busy bank")
    for name in ("CNT_RUN", "CNT_ISSUE", "CNT_STALL_BANK", "CNT_GAP_MAX"):
        assert alone[name] == beside[name], "%s %d alone, %d beside the spread" % (name, alone[name], beside[name])
    assert len(transfers) == vmd_env.GRID_BEATS_PER_ATOM
    env.log.info("one bank busy: %d pairs, CNT_RUN %d, CNT_STALL_BANK %d, the spread's first beat %d cycles after "
                 "its doorbell", npairs, beside["CNT_RUN"], beside["CNT_STALL_BANK"], transfers[0].cycle - start)
    await env.check_registers()
    await env.finish()


# -----------------------------------------------------------------------------
# Abort and reset
# -----------------------------------------------------------------------------
async def start_cut_spread(env, frac, charges, descs, model_stop=0):
    """Hand over descs that an abort or reset will cut; the spreads the model does not run are expected as cut."""
    placed = await env.submit(descs, model_stop=model_stop)
    grid = env.model.regs["SPREAD_GRID"]
    for desc in descs[model_stop:]:
        if desc.opcode == spread.OP_SPREAD_CHARGES:
            env.grid.expect_spread(frac, charges, desc.first, desc.count, grid)
    return placed


async def abort_mid_spread(dut, ready_low):
    env = await vmd_env.make_env(dut, grid_patterns=True)
    count = 256
    frac, charges = await random_atoms_loaded(env, count)
    env.grid.ready_random(0.5)
    mark = len(env.grid.transfers)
    await start_cut_spread(env, frac, charges, [spread_charges(0, count), image.fence(True)])
    await env.grid.wait_beats(mark + count, vmd_env.spread_timeout(count))
    if ready_low:
        env.grid.ready_low()
        await env.grid.wait_presented(2000)
        await ClockCycles(dut.clk, 50)
    else:
        env.grid.ready_high()
    cut = len(env.grid.transfers)
    await env.abort()
    if ready_low:
        await ClockCycles(dut.clk, 300)
        assert len(env.grid.transfers) == cut, "beats transferred with tready low"
        assert (await env.reg("STATUS")) & model.STATUS_ABORT_BUSY, "abort ended with a beat waiting on tready"
        env.grid.ready_random(0.5)
    await finish_abort(env)

    after = env.grid.transfers[cut:]
    sent = env.grid.transfers[mark:]
    assert closing_beats(sent) == [len(sent) - 1], "closing beats at %s of %d beats" % (closing_beats(sent),
                                                                                      len(sent))
    assert len(sent) - 1 < vmd_env.GRID_BEATS_PER_ATOM * count, "the abort came after the last beat"
    if ready_low:
        assert len(after) == 2, "%d beats after the abort, expected the waiting beat and the closing beat" % len(
            after)
    env.log.info("abort with tready %s: %d beats sent, %d after the abort write began, then the closing beat",
                 "low" if ready_low else "high", len(sent) - 1, len(after) - 1)
    await env.check_registers()

    env.log.info("clean step: %s", env.grid.random_ready())
    await vmd_env.spread_and_fence(env, [(0, count)])
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def abort_mid_spread_tready_low(dut):
    """Abort while a beat waits on tready: the beat, then the closing beat, then a clean spread."""
    await abort_mid_spread(dut, ready_low=True)


@cocotb.test()
async def abort_mid_spread_tready_high(dut):
    """Abort while beats flow: the closing beat ends the packet, then a clean spread."""
    await abort_mid_spread(dut, ready_low=False)


@cocotb.test()
async def abort_with_job_queued(dut):
    """Abort during the first of two spreads: the queued one sends nothing."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    count = 256
    frac, charges = await random_atoms_loaded(env, count)
    env.grid.ready_random(0.5)
    mark = len(env.grid.transfers)
    await start_cut_spread(env, frac, charges, [spread_charges(0, count), spread_charges(0, count // 2),
                                                image.fence(True)])
    await env.grid.wait_beats(mark + count, vmd_env.spread_timeout(count))
    await env.abort()
    await finish_abort(env)
    sent = env.grid.transfers[mark:]
    assert closing_beats(sent) == [len(sent) - 1], "closing beats at %s of %d beats" % (closing_beats(sent),
                                                                                      len(sent))
    assert not any(t.beat.last for t in sent[:-1]), "a packet ended before the abort"
    env.log.info("abort with a job queued: %d beats of the first spread, then the closing beat", len(sent) - 1)
    await env.check_registers()

    env.log.info("clean step: %s", env.grid.random_ready())
    await vmd_env.spread_and_fence(env, [(0, count), (count // 2, count // 2)])
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def abort_between_packets(dut):
    """Abort after one packet's tlast, with the next spread behind a LOAD_ATOMS: no closing beat."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    count = 64
    frac, charges = await random_atoms_loaded(env, count)
    address = scenario.write_atoms(env.memory, env.alloc, frac, np.zeros(count, dtype=np.int64), charges)
    env.grid.ready_random(0.7)
    env.grid.hold_after_last = True
    mark = len(env.grid.transfers)
    await start_cut_spread(env, frac, charges, [spread_charges(0, count), image.load_atoms(address, count),
                                                spread_charges(0, count), image.fence(True)], model_stop=1)
    await env.grid.wait_until(lambda: any(t.beat.last for t in env.grid.transfers[mark:]),
                              vmd_env.spread_timeout(count), "the first packet's tlast")
    done = len(env.grid.transfers)
    await env.abort()
    await ClockCycles(dut.clk, 200)
    env.grid.ready_random(0.5)
    await finish_abort(env)
    assert len(env.grid.transfers) == done, "%d beats after the packet ended" % (len(env.grid.transfers) - done)

    # the LOAD_ATOMS may have been cut, so the atoms are loaded again
    await env.check_registers(("RING_HEAD", "COMPLETED", "IRQ_STATUS", "ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI",
                               "ATOM_COUNT", "STATUS"))
    env.log.info("clean step: %s", env.grid.random_ready())
    await env.submit([image.load_atoms(address, count), spread_charges(0, count), image.fence(True)])
    await env.wait_fence(vmd_env.spread_timeout(count))
    assert env.grid.pending() == 0
    await env.check_registers()
    await env.finish()


def ready_for(sink, total):
    """tready high until total beats have been transferred in all, then low."""
    while True:
        yield int(len(sink.transfers) < total)


@cocotb.test()
async def abort_with_last_beat_presented(dut):
    """Abort while the tlast beat waits on tready: that beat ends the packet, and no closing beat follows."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    count = 8
    await random_atoms_loaded(env, count)
    beats = vmd_env.GRID_BEATS_PER_ATOM * count
    mark = len(env.grid.transfers)
    env.grid.pattern = ready_for(env.grid, mark + beats - 1)
    await env.submit([spread_charges(0, count), image.fence(True)], model_stop=1)
    await env.grid.wait_beats(mark + beats - 1, vmd_env.spread_timeout(count))
    await env.grid.wait_presented(2000)
    await ClockCycles(dut.clk, 20)
    assert env.grid.held is not None and env.grid.held.last, "the beat waiting on tready is not the tlast beat"
    await env.abort()
    await ClockCycles(dut.clk, 200)
    assert len(env.grid.transfers) == mark + beats - 1, "a beat transferred with tready low"
    assert (await env.reg("STATUS")) & model.STATUS_ABORT_BUSY, "abort ended with the tlast beat waiting"
    env.grid.ready_random(0.5)
    await finish_abort(env)

    sent = env.grid.transfers[mark:]
    assert len(sent) == beats, "%d beats for a spread of %d" % (len(sent), beats)
    assert sent[-1].beat.last and not closing_beats(sent), "closing beats at %s" % closing_beats(sent)
    env.log.info("abort with the tlast beat presented: %d beats, the packet ended by its own tlast", len(sent))
    await env.check_registers()

    env.log.info("clean step: %s", env.grid.random_ready())
    await vmd_env.spread_and_fence(env, [(0, count)])
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def abort_before_first_beat(dut):
    """Abort while a spread waits for a bank that a run reads every cycle: no beat at all, no closing beat."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    banks = env.cfg["banks"]
    box, nlist, table_set = vmd_env.water_case(WATER_ATOMS, 44)
    lists = [(i, j[j % banks == BUSY_BANK], c[j % banks == BUSY_BANK]) for i, j, c in nlist.lists]
    busy = vmd_env.leading_lists(water.NeighborList([entry for entry in lists if len(entry[1])]), BUSY_PAIRS)
    buffers = await env.write_inputs(box, table_set, [busy])
    await env.set_box(box.box_reg)
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)
    address, count, npairs = buffers.lists[0]
    atom = BUSY_BANK + 3 * banks
    env.grid.ready_high()

    await env.write_reg("CNT_CTRL", 1)
    mark = len(env.grid.transfers)
    run_placed = await env.submit([image.run_pairs(address, count, npairs)], model_stop=0)
    await wait_reg(env, "CNT_ISSUE", lambda v: v >= npairs // 4, env.step_timeout(npairs))

    # The model stays stopped before the run, which the abort cuts
    tail, _ = env.put([spread_charges(atom, 1), image.fence(True)])
    await env.raw_write("RING_TAIL", tail)
    env.model.hand_over(tail, stop_before=run_placed[0])
    env.grid.expect_spread(box.frac, box.charges, atom, 1, env.model.regs["SPREAD_GRID"])
    await ClockCycles(dut.clk, 800)
    issued = await env.reg("CNT_ISSUE")
    assert issued < npairs, "the run ended before the abort"
    head = await env.reg("RING_HEAD")
    assert head == (tail - 1) % env.ring.size, "RING_HEAD %d: the spread was not taken beside the run" % head
    assert len(env.grid.transfers) == mark and env.grid.held is None, "the spread sent a beat beside the run"
    await env.abort(runs_cut=1)
    await finish_abort(env)
    assert len(env.grid.transfers) == mark, "%d beats after an abort before the first beat" % (
        len(env.grid.transfers) - mark)
    env.log.info("abort before the first beat: %d of %d pairs issued, no beat sent", issued, npairs)
    await env.check_registers()

    env.log.info("clean step: %s", env.grid.random_ready())
    await vmd_env.spread_and_fence(env, [(atom, 1)])
    await env.check_registers()
    await env.finish()


async def reset_mid_spread(dut, ready_low):
    env = await vmd_env.make_env(dut, grid_patterns=True)
    count = 256
    frac, charges = await random_atoms_loaded(env, count)
    env.grid.ready_random(0.5)
    mark = len(env.grid.transfers)
    await start_cut_spread(env, frac, charges, [spread_charges(0, count), image.fence(True)])
    await env.grid.wait_beats(mark + count, vmd_env.spread_timeout(count))
    if ready_low:
        env.grid.ready_low()
        await env.grid.wait_presented(2000)
        await ClockCycles(dut.clk, 50)

    async def first_read():
        return await env.axil.read(model.OFFSET["ID"], 4)

    task, handshake = await env.reset(cycles=12, first_access=first_read)
    resp = await task
    assert handshake["ar"], "first-cycle read not accepted in that cycle"
    assert resp.resp == AxiResp.OKAY and int.from_bytes(resp.data, "little") == 0x564D4401
    assert env.grid.abandoned and 0 < env.grid.abandoned[-1].received < vmd_env.GRID_BEATS_PER_ATOM * count
    sent = env.grid.transfers[mark:]
    assert not closing_beats(sent), "closing beat at a reset"
    env.log.info("reset with tready %s after %d beats", "low" if ready_low else "high", len(sent))

    await env.wait_sweep()
    await env.write_reg("IRQ_ENABLE", model.IRQ_FENCE | model.IRQ_ERROR | model.IRQ_ABORT)
    await env.check_registers()
    env.log.info("clean step: %s", env.grid.random_ready())
    await vmd_env.load_atoms(env, frac, charges)
    await vmd_env.spread_and_fence(env, [(0, count)])
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def reset_mid_spread_tready_low(dut):
    """Reset while a beat waits on tready: tvalid low in reset, no closing beat, a first-cycle access, a clean
    spread."""
    await reset_mid_spread(dut, ready_low=True)


@cocotb.test()
async def reset_mid_spread_tready_high(dut):
    """Reset while beats flow: tvalid low in reset, no closing beat, a first-cycle access, a clean spread."""
    await reset_mid_spread(dut, ready_low=False)
