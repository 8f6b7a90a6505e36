# =============================================================================
# test_top_build_errors.py : BUILD_LIST stops, decode faults and write errors
# =============================================================================

import cocotb
import numpy as np

import vmd_env
from vmd_env import Grid
from vmd_model import image, model

ATOMS        = 96
ATOM_SEED    = 31
LIST_CUTOFF  = 0.24
GRID         = Grid((4, 4, 4), 1)
SEEDS        = (1, 2, 3)
WRITE_ATOMS  = 384
WRITE_CUTOFF = 0.5
WRITE_GRID   = Grid((3, 3, 3), 1)
PAST_WORDS   = 300
WRITE_LATENCIES = ((2, 40), (50, 200), (150, 400))
WORDS_PER_BEAT  = image.BEAT_BYTES // 2


class Case:
    """Atoms loaded once, a list cutoff and the lists of a clean build."""

    def __init__(self, env, layout, list_cutoff):
        self.env = env
        self.layout = layout
        self.list_cutoff2 = vmd_env.cutoff2_register(list_cutoff)
        self.lists = []

    async def load(self):
        env = self.env
        system = self.layout.system
        await env.set_box(system.box_reg, env.box_tilt(system))
        await vmd_env.set_grid(env, self.layout.grid, self.list_cutoff2)
        step = await vmd_env.built_step(env, self.layout, self.list_cutoff2, label="clean build")
        self.lists = [(i, len(j)) for i, j, _ in step.nlist.lists]
        assert len(self.lists) >= 3, "too few lists for first, middle and last"
        return step

    @property
    def walk(self):
        """i atoms in walk order: home cells by index, atoms ascending."""
        atoms = []
        for first, count in self.layout.table.tolist():
            atoms += range(first, first + count)
        return atoms

    def words_before(self, index):
        return sum(2 + n for _, n in self.lists[:index])

    def inputs(self, capacity=None, rows=None):
        if capacity is None:
            capacity = self.words_before(len(self.lists)) + 64
        if rows is None:
            rows = vmd_env.exclusion_words(self.layout.system, self.layout.count)
        return vmd_env.write_build_inputs(self.env, self.layout, capacity, rows=rows)

    async def expect(self, buffers, cause, label):
        env = self.env
        descs = [image.fence(False), vmd_env.build_descriptor(buffers), image.fence(True)]
        await vmd_env.expect_stop(env, descs, cause, 1, vmd_env.build_timeout(env, self.layout))
        vmd_env.check_list_memory(env, buffers)
        env.log.info("%s: %s", label, model.CAUSE_NAMES[cause])


async def make_case(dut, atoms=ATOMS, grid=GRID, list_cutoff=LIST_CUTOFF):
    env = await vmd_env.make_env(dut)
    layout = vmd_env.bin_system(vmd_env.water_system(atoms, ATOM_SEED), grid)
    case = Case(env, layout, list_cutoff)
    await case.load()
    return env, case


def reseed(env, seed):
    """Memory latencies and channel pauses of one seed."""
    env.rng.seed(seed)
    env.set_backpressure(0.2)


def positions(count):
    return {"first": 0, "middle": count // 2, "last": count - 1}


def set_word(rows, atom, index, value):
    rows = rows.copy()
    rows[atom, index] = value
    return rows


# -----------------------------------------------------------------------------
# Descriptor checks
# -----------------------------------------------------------------------------
@cocotb.test()
async def descriptor_faults(dut):
    """NOT_LOADED before the atoms, RESERVED and MISALIGNED fields, and the lowest cause of two."""
    env = await vmd_env.make_env(dut)
    layout = vmd_env.bin_system(vmd_env.water_system(ATOMS, ATOM_SEED), GRID)
    buffers = vmd_env.write_build_inputs(env, layout, 4096)
    await env.set_box(layout.system.box_reg)
    await vmd_env.set_grid(env, GRID, vmd_env.cutoff2_register(LIST_CUTOFF))

    # nothing loaded
    await vmd_env.expect_stop(env, [image.fence(False), vmd_env.build_descriptor(buffers), image.fence(True)],
                              model.CAUSE_NOT_LOADED, 1)
    await env.submit([image.load_atoms(buffers.atoms, layout.count), image.fence(True)])
    await env.wait_fence(20000)

    rows = buffers.excl
    build = vmd_env.build_list
    cases = [
        (build(buffers.list + 32, 4096, buffers.cells, rows), model.CAUSE_MISALIGNED),
        (build(buffers.list, 4096, buffers.cells + 4, rows), model.CAUSE_MISALIGNED),
        (build(buffers.list, 4096, buffers.cells, rows + 8), model.CAUSE_MISALIGNED),
        (build(buffers.list, 4096, buffers.cells, extra=rows << vmd_env.EXCL_ADDRESS_LSB), model.CAUSE_RESERVED),
        (build(buffers.list, 4096, buffers.cells, rows, extra=1 << 13), model.CAUSE_RESERVED),
        (build(buffers.list, 4096, buffers.cells, rows, extra=1 << 31), model.CAUSE_RESERVED),
        (build(buffers.list, 4096, buffers.cells, rows, extra=1 << image.IRQ_BIT), model.CAUSE_RESERVED),
        (build(buffers.list, 4096, buffers.cells, rows, extra=1 << image.CLEAR_BIT), model.CAUSE_RESERVED),
        (build(buffers.list, 4096, buffers.cells, rows, extra=1 << image.ENERGY_BIT), model.CAUSE_RESERVED),
        (build(buffers.list, 4096, buffers.cells, rows, extra=1 << image.VIRIAL_BIT), model.CAUSE_RESERVED),
        (build(buffers.list, 4096, buffers.cells, rows, extra=1 << 16), model.CAUSE_RESERVED),
        (build(buffers.list + 32, 4096, buffers.cells, rows, extra=1 << 20), model.CAUSE_RESERVED),
        (vmd_env.run_built(extra=1 << image.COUNT_LSB), model.CAUSE_RESERVED),
        (vmd_env.run_built(extra=64 << image.ADDRESS_LSB), model.CAUSE_RESERVED),
        (vmd_env.run_built(extra=1 << image.NPAIRS_LSB), model.CAUSE_RESERVED),
    ]
    for desc, cause in cases:
        await vmd_env.expect_stop(env, [image.fence(False), desc, image.fence(True)], cause, 1)

    # the ring still builds
    await vmd_env.set_grid(env, GRID, vmd_env.cutoff2_register(LIST_CUTOFF))
    await vmd_env.run_build(env, [vmd_env.build_descriptor(buffers), image.fence(True)],
                            vmd_env.build_timeout(env, layout))
    vmd_env.check_list_memory(env, buffers)
    await env.check_registers(vmd_env.BUILD_REGISTERS)
    await env.finish()


# -----------------------------------------------------------------------------
# Cell table
# -----------------------------------------------------------------------------
@cocotb.test()
async def cell_table_stops(dut):
    """INDEX in the first, a middle and the last entry, and AXI_READ on the first, a middle and the last
    beat, on every seed."""
    env, case = await make_case(dut)
    layout = case.layout
    cells = layout.grid.cells
    beats = image.beats(vmd_env.CELL_BYTES * cells)
    for seed in SEEDS:
        reseed(env, seed)
        for name, cell in positions(cells).items():
            first, count = (int(v) for v in layout.table[cell])
            entries = [(layout.count + 1 - count, count) if count else (layout.count + 1, 0)]
            if name == "middle":
                entries.append((0xFFFF, 0xFFFF))
            for first, count in entries:
                buffers = case.inputs()
                entry = (first | count << 16).to_bytes(4, "little")
                env.memory.write(buffers.cells + vmd_env.CELL_BYTES * cell, entry)
                await case.expect(buffers, model.CAUSE_INDEX, "seed %d, INDEX in the %s entry (%d + %d)" % (
                    seed, name, first, count))
        for name, beat in positions(beats).items():
            buffers = case.inputs()
            address = buffers.cells + image.BEAT_BYTES * beat
            env.inject_read_error(address, address + image.BEAT_BYTES, vmd_env.RESP_SLVERR if seed % 2
                                  else vmd_env.RESP_DECERR)
            await case.expect(buffers, model.CAUSE_AXI_READ, "seed %d, AXI_READ on the %s table beat" % (
                seed, name))
    await env.finish()


# -----------------------------------------------------------------------------
# Exclusion rows
# -----------------------------------------------------------------------------
@cocotb.test()
async def row_stops(dut):
    """AXI_READ, LIST_FORMAT and INDEX in the row of the first, a middle and the last i atom, on every seed."""
    env, case = await make_case(dut)
    walk = case.walk
    count = case.layout.count
    base = vmd_env.exclusion_words(case.layout.system, count)
    for seed in SEEDS:
        reseed(env, seed)
        for name, index in positions(len(walk)).items():
            atom = walk[index]

            buffers = case.inputs(rows=base)
            row = buffers.excl + vmd_env.EXCL_ROW_BYTES * atom
            env.inject_read_error(row, row + vmd_env.EXCL_ROW_BYTES, vmd_env.RESP_SLVERR if seed % 2
                                  else vmd_env.RESP_DECERR)
            await case.expect(buffers, model.CAUSE_AXI_READ, "seed %d, AXI_READ on the row of the %s atom" % (
                seed, name))

            rows = set_word(base, atom, 20, 3 << vmd_env.WORD_CLASS_LSB | 5)
            await case.expect(case.inputs(rows=rows), model.CAUSE_LIST_FORMAT,
                              "seed %d, class 3 in the row of the %s atom" % (seed, name))

            rows = set_word(base, atom, 31, 1 << vmd_env.WORD_CLASS_LSB | count)
            await case.expect(case.inputs(rows=rows), model.CAUSE_INDEX,
                              "seed %d, partner %d in the row of the %s atom" % (seed, count, name))
    await env.finish()


# -----------------------------------------------------------------------------
# Capacity
# -----------------------------------------------------------------------------
@cocotb.test()
async def list_full_stops(dut):
    """LIST_FULL at the first, a middle and the last list, one word short of each, on every seed."""
    env, case = await make_case(dut)
    for seed in SEEDS:
        reseed(env, seed)
        for name, index in positions(len(case.lists)).items():
            capacity = case.words_before(index + 1) - 1
            await case.expect(case.inputs(capacity), vmd_env.CAUSE_LIST_FULL,
                              "seed %d, LIST_FULL at the %s list (capacity %d)" % (seed, name, capacity))
    await env.finish()


# -----------------------------------------------------------------------------
# Stop order
# -----------------------------------------------------------------------------
@cocotb.test()
async def first_failing_point(dut):
    """The first failing point wins, and at one row AXI_READ ranks before LIST_FORMAT before INDEX."""
    env, case = await make_case(dut)
    layout = case.layout
    count = layout.count
    base = vmd_env.exclusion_words(layout.system, count)
    lists = case.lists
    middle = len(lists) // 2
    atom = lists[middle][0]
    earlier = lists[middle - 1][0]
    assert earlier != atom, "the list before the middle one is of the same atom"
    format_word = 3 << vmd_env.WORD_CLASS_LSB | 5
    index_word = 1 << vmd_env.WORD_CLASS_LSB | count

    # one row with all three faults, then with two
    rows = set_word(set_word(base, atom, 10, index_word), atom, 25, format_word)
    buffers = case.inputs(rows=rows)
    row = buffers.excl + vmd_env.EXCL_ROW_BYTES * atom
    env.inject_read_error(row, row + vmd_env.EXCL_ROW_BYTES)
    await case.expect(buffers, model.CAUSE_AXI_READ, "read error, class 3 and index in one row")
    await case.expect(case.inputs(rows=rows), model.CAUSE_LIST_FORMAT, "index before class 3 in one row")

    # a row ranks before the lists of its own atom, and after the lists of the atoms before it
    capacity = case.words_before(middle)
    rows = set_word(base, atom, 31, format_word)
    await case.expect(case.inputs(capacity, rows), model.CAUSE_LIST_FORMAT, "row before its atom's full list")
    await case.expect(case.inputs(capacity - 1, rows), vmd_env.CAUSE_LIST_FULL, "full list before a later row")

    # cell table entries in index order, whatever beat fails
    cell = layout.grid.cells // 2
    beat = cell // (image.BEAT_BYTES // vmd_env.CELL_BYTES)
    for error_beat, cause in ((beat + 1, model.CAUSE_INDEX), (beat - 1, model.CAUSE_AXI_READ)):
        buffers = case.inputs()
        env.memory.write(buffers.cells + vmd_env.CELL_BYTES * cell, (count + 1).to_bytes(4, "little"))
        address = buffers.cells + image.BEAT_BYTES * error_beat
        env.inject_read_error(address, address + image.BEAT_BYTES)
        await case.expect(buffers, cause, "bad entry in beat %d, read error on beat %d" % (beat, error_beat))
    await env.finish()


# -----------------------------------------------------------------------------
# Write errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def write_error_before_capacity(dut):
    """Capacity 1 to 300 words past the first word of a failing write region gives AXI_WRITE, on every seed
    with its own write latency."""
    env, case = await make_case(dut, WRITE_ATOMS, WRITE_GRID, WRITE_CUTOFF)
    rng = np.random.default_rng(env.seed)
    ends = np.cumsum([2 + n for _, n in case.lists])
    total = int(ends[-1])
    for seed, latency in zip(SEEDS, WRITE_LATENCIES):
        reseed(env, seed)
        env.write_latency = latency
        beat = int(rng.integers(2, total // WORDS_PER_BEAT - 12))
        boundary = WORDS_PER_BEAT * beat
        reach = int(ends[ends > boundary][0]) - boundary
        capacity = boundary + int(rng.integers(reach, PAST_WORDS + 1))
        buffers = case.inputs(capacity)
        low = buffers.list + image.BEAT_BYTES * beat
        env.inject_write_error(low, buffers.list + buffers.region, vmd_env.RESP_DECERR if seed % 2
                               else vmd_env.RESP_SLVERR)
        await case.expect(buffers, model.CAUSE_AXI_WRITE, "seed %d, write latency %s, errors from word %d, "
                          "capacity %d of %d words" % (seed, latency, boundary, capacity, total))
    env.write_latency = vmd_env.WRITE_LATENCY
    await env.finish()


@cocotb.test()
async def write_error_on_last_beat(dut):
    """A clean build whose last list beat alone gets an error response stops with AXI_WRITE and holds no built
    list, at short and long write latencies. The builder's done and the error report can meet in one cycle."""
    env, case = await make_case(dut, WRITE_ATOMS, WRITE_GRID, WRITE_CUTOFF)
    total = int(sum(2 + n for _, n in case.lists))
    last_beat = (total - 1) // WORDS_PER_BEAT
    for seed, latency in zip(SEEDS, ((2, 40), (50, 200), (100, 100))):
        reseed(env, seed)
        env.write_latency = latency
        buffers = case.inputs()
        low = buffers.list + image.BEAT_BYTES * last_beat
        env.inject_write_error(low, low + image.BEAT_BYTES, vmd_env.RESP_SLVERR)
        await case.expect(buffers, model.CAUSE_AXI_WRITE, "seed %d, write latency %s, error on the last beat %d"
                          % (seed, latency, last_beat))
    env.write_latency = vmd_env.WRITE_LATENCY
    await env.finish()
