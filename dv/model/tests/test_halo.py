# =============================================================================
# test_halo.py : force export, import and box decomposition
# =============================================================================

import numpy as np
import pytest

from vmd_model import halo, image, model, numeric, scenario
from vmd_model import system as water

from test_model import Bench as ModelBench

RING_SIZE = 256
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
class Bench(ModelBench):
    def __init__(self, build="small"):
        super().__init__(build, RING_SIZE)

    def put_bytes(self, data):
        address = self.alloc.alloc(len(data))
        self.memory.write(address, data)
        return address

    def load_random_atoms(self, count, seed=5):
        rng = np.random.default_rng(seed)
        frac = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.uint64)
        address = scenario.write_atoms(self.memory, self.alloc, frac, np.zeros(count, np.int64),
                                       np.zeros(count, np.int64))
        self.submit([image.load_atoms(address, count)])
        assert self.model.err_cause == 0

    def records(self, values):
        return self.put_bytes(image.force_records_image(values))

    def index(self, words):
        return self.put_bytes(image.index_image(words))

    def state(self, count):
        forces, overflow, known = self.model.accumulators.read(count)
        return forces.copy(), overflow.copy(), known.copy()


def signed48(value):
    return numeric.to_signed(value, 48)


# -----------------------------------------------------------------------------
# Images and descriptors
# -----------------------------------------------------------------------------
def test_index_image_padding():
    data = image.index_image([1, 0xFFFF, 0x1234])
    assert len(data) == 64
    assert data[:6] == bytes([1, 0, 0xFF, 0xFF, 0x34, 0x12]) and not any(data[6:])
    assert len(image.index_image(range(32))) == 64
    assert len(image.index_image(range(33))) == 128
    assert image.index_image([]) == b""


def test_force_record_image():
    data = image.force_records_image([(-1, 1 << 64 | 5, (1 << 63) + 2, 0b101), (7, 8, 9, 0xFF)])
    assert len(data) == 64
    first = int.from_bytes(data[:32], "little")
    assert first & MASK64 == MASK64
    assert first >> 64 & MASK64 == 5
    assert first >> 128 & MASK64 == (1 << 63) + 2
    assert first >> 192 == 0b101
    second = int.from_bytes(data[32:], "little")
    assert second >> 192 == 0b111
    assert len(image.force_records_image([(0, 0, 0, 0)] * 3)) == 128
    assert image.parse_record_values(data, 2)[0] == (MASK64, 5, (1 << 63) + 2, 0b101)


def test_descriptor_fields():
    export = image.export_forces(0x1000, 0xFFFFFFF0, 0x20, clear=True)
    assert export.opcode == image.OP_EXPORT_FORCES
    assert (export.address, export.first, export.count, export.clear) == (0x1000, 0xFFFFFFF0, 0x20, True)
    assert export.word >> 9 & 1 and not export.word & ~image.USED_BITS[image.OP_EXPORT_FORCES]
    imported = image.import_forces(0x2000, 0x3040, 65536)
    assert imported.opcode == image.OP_IMPORT_FORCES
    assert (imported.address, imported.index, imported.count) == (0x2000, 0x3040, 65536)
    assert imported.word >> 192 == 0x3040 and not imported.word & ~image.USED_BITS[image.OP_IMPORT_FORCES]
    assert "EXPORT_FORCES" in str(export) and "IMPORT_FORCES" in str(imported)


# -----------------------------------------------------------------------------
# Import walk
# -----------------------------------------------------------------------------
def test_walk_adds_in_order():
    records = [(-1, 1 << 50 | 3, 5, 0b1111), (2, 3, 4, 0)]
    adds, cause = halo.import_walk([7, 7], records, 8)
    assert cause is None
    assert adds == [(7, (MASK48, 3, 5), 0b111), (7, (2, 3, 4), 0)]


def test_walk_stop_rules():
    records = [(k, 0, 0, 0) for k in range(100)]
    words = list(range(100))
    assert halo.import_walk(words, records, 100) == ([(k, (k, 0, 0), 0) for k in range(100)], None)

    # INDEX, LIST_FORMAT and a word of 0xFFFF
    adds, cause = halo.import_walk(words[:5] + [100] + words[6:], records, 100)
    assert cause == halo.CAUSE_INDEX and len(adds) == 5
    adds, cause = halo.import_walk(words[:5] + [0x4001] + words[6:], records, 100)
    assert cause == halo.CAUSE_LIST_FORMAT and len(adds) == 5
    adds, cause = halo.import_walk(words[:5] + [0xFFFF], records, 100)
    assert cause == halo.CAUSE_LIST_FORMAT and len(adds) == 5

    # a failed beat fails every position it holds, ahead of the word checks
    adds, cause = halo.import_walk(words[:33] + [0xFFFF] + words[34:], records, 100, index_beat_errors={1})
    assert cause == halo.CAUSE_AXI_READ and len(adds) == 32
    adds, cause = halo.import_walk(words, records, 100, record_beat_errors={10, 3})
    assert cause == halo.CAUSE_AXI_READ and len(adds) == 6
    adds, cause = halo.import_walk([0x8000] + words[1:], records, 100, record_beat_errors={3})
    assert cause == halo.CAUSE_LIST_FORMAT and adds == []


def test_walk_bad_word_before_failed_beat():
    """ATOM_COUNT 4,000 with index word 0 of 4,090 reports INDEX and adds nothing, whatever fails later."""
    words = [4090] + list(range(1, 1000))
    records = [(1, 1, 1, 0)] * 1000
    for errors in (frozenset(), frozenset(range(192, 208))):
        adds, cause = halo.import_walk(words, records, 4000, record_beat_errors=errors)
        assert cause == halo.CAUSE_INDEX and adds == []


# -----------------------------------------------------------------------------
# Model execution
# -----------------------------------------------------------------------------
def test_export_records_and_clear():
    bench = Bench()
    bench.load_random_atoms(40)
    values = [(k * 1000 - 7000, -k, (k % 3) << 20, 0) for k in range(40)]
    bench.submit([image.import_forces(bench.records(values), bench.index(range(40)), 40)])
    assert bench.model.err_cause == 0
    bench.model.energy_total = 77
    bench.model.virial_total = [1, 2, 3, 4, 5, 6]
    before, _, _ = bench.state(40)

    out = bench.alloc.alloc(image.export_bytes(5))
    bench.submit([image.export_forces(out, 11, 5, clear=True), image.fence(False)])
    assert bench.model.err_cause == 0
    export = bench.model.exports[-1]
    assert export.forces.tolist() == before[11:16].tolist() and not export.overflow.any()
    parsed, overflow, upper = image.parse_records(bench.memory.read(out, 5 * 32), 5)
    assert parsed.tolist() == before[11:16].tolist() and not overflow.any() and not upper.any()
    after, _, _ = bench.state(40)
    assert not after[11:16].any()
    assert after[:11].tolist() == before[:11].tolist() and after[16:].tolist() == before[16:].tolist()
    assert bench.model.energy_total == 77 and bench.model.virial_total == [1, 2, 3, 4, 5, 6]
    assert bench.read("COMPLETED") == 4

    # without clear the sums stay
    bench.submit([image.export_forces(out, 0, 40)])
    assert bench.state(40)[0].tolist() == after.tolist()


@pytest.mark.parametrize("first, count", [(0xFFFFFFF0, 0x20), (1, 0xFFFFFFFF), (40, 1), (39, 2), (0, 41)])
def test_export_range_clears_nothing(first, count):
    bench = Bench()
    bench.load_random_atoms(40)
    bench.submit([image.import_forces(bench.records([(5, 6, 7, 0)] * 40), bench.index(range(40)), 40)])
    before = bench.state(40)[0]
    placed = bench.submit([image.export_forces(bench.alloc.alloc(64), first, count, clear=True)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_RANGE
    assert bench.model.err_addr == bench.ring.address(placed[0])
    assert bench.state(40)[0].tolist() == before.tolist() and not bench.model.exports


def test_check_order():
    # RANGE ahead of NOT_LOADED: ATOM_COUNT is 0 after reset
    bench = Bench()
    bench.submit([image.export_forces(0x1000, 0, 1)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_RANGE

    bench = Bench()
    bench.submit([image.import_forces(0x1000, 0x2000, 1)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_NOT_LOADED

    # a failed load leaves ATOM_COUNT set and the atoms not loaded
    bench = Bench()
    atoms = scenario.write_atoms(bench.memory, bench.alloc, np.zeros((8, 3), np.uint64), np.zeros(8, np.int64),
                                 np.zeros(8, np.int64))
    bench.model.read_errors.append((atoms, atoms + 64))
    bench.submit([image.load_atoms(atoms, 8)])
    bench.write("CTRL", 1)
    bench.ring.restart()
    bench.submit([image.export_forces(0x1000, 0, 8)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_NOT_LOADED


@pytest.mark.parametrize("desc, cause", [
    (image.descriptor(image.OP_EXPORT_FORCES, count=1, address=0x1000, extra=1 << 8), model.CAUSE_RESERVED),
    (image.descriptor(image.OP_EXPORT_FORCES, count=1, address=0x1000, extra=1 << 160), model.CAUSE_RESERVED),
    (image.descriptor(image.OP_EXPORT_FORCES, count=1, address=0x1000, extra=1 << 10), model.CAUSE_RESERVED),
    (image.descriptor(image.OP_IMPORT_FORCES, count=1, address=0x1000, extra=1 << 9), model.CAUSE_RESERVED),
    (image.descriptor(image.OP_IMPORT_FORCES, count=1, address=0x1000, extra=1 << 191), model.CAUSE_RESERVED),
    (image.descriptor(image.OP_IMPORT_FORCES, count=1, address=0x1000, extra=1 << 128), model.CAUSE_RESERVED),
    (image.export_forces(0x1020, 0, 1), model.CAUSE_MISALIGNED),
    (image.import_forces(0x1001, 0x2000, 1), model.CAUSE_MISALIGNED),
    (image.import_forces(0x1000, 0x2020, 1), model.CAUSE_MISALIGNED),
    (image.import_forces(0x1000, 0x2020, 0), model.CAUSE_MISALIGNED),
    (image.export_forces(0x1000, 0, 0), model.CAUSE_RANGE),
    (image.import_forces(0x1000, 0x2000, 0), model.CAUSE_RANGE),
    (image.import_forces(0x1000, 0x2000, 65537), model.CAUSE_RANGE),
    (image.descriptor(image.OP_IMPORT_FORCES, count=2, address=0x1000, extra=1 << 8 | 0x40 << 192),
     model.CAUSE_RESERVED),
])
def test_decode_checks(desc, cause):
    bench = Bench()
    bench.load_random_atoms(4)
    placed = bench.submit([image.fence(False), desc, image.fence(True)])
    assert bench.read("ERR_CAUSE") == cause
    assert bench.model.err_addr == bench.ring.address(placed[1])
    assert bench.read("COMPLETED") == 2


def test_import_wraps_and_flags():
    bench = Bench()
    bench.load_random_atoms(16)
    top = (1 << 47) - 1
    values = [
        (top, 0, 0, 0),                       # atom 1 x at the top
        (1, 0, 0, 0),                         # wraps to -2^47: overflow x
        (1 << 60 | 5, -3, 0, 0b010),          # bits 63:48 ignored, flag y
        (0, -(1 << 47), 0, 0),                # atom 3 y at the bottom
        (0, -1, 0, 0),                        # wraps: overflow y
        (0, 0, 9, 0b100 | 0b1000),            # record bits above 194 ignored
    ]
    words = [1, 1, 2, 3, 3, 4]
    bench.submit([image.import_forces(bench.records(values), bench.index(words), len(words))])
    assert bench.model.err_cause == 0
    forces, overflow, known = bench.state(16)
    assert forces[1].tolist() == [-(1 << 47), 0, 0] and overflow[1].tolist() == [True, False, False]
    assert forces[2].tolist() == [5, -3, 0] and overflow[2].tolist() == [False, True, False]
    assert forces[3].tolist() == [0, (1 << 47) - 1, 0] and overflow[3].tolist() == [False, True, False]
    assert forces[4].tolist() == [0, 0, 9] and overflow[4].tolist() == [False, False, True]
    assert known[1:5].all()
    bench.submit([image.fence(False)])
    assert bench.read("COMPLETED") == 3


def test_import_and_pairs_share_the_add():
    """A contribution imported gives the accumulator the pairs' add gives it."""
    rng = np.random.default_rng(9)
    rows = rng.integers(-(1 << 46), 1 << 46, size=(30, 3))
    atoms = rng.integers(0, 6, size=30)
    direct = model.AccumulatorArray(8)
    direct.add(atoms, rows, np.zeros((30, 3), bool))

    bench = Bench()
    bench.load_random_atoms(8)
    values = [tuple(int(v) for v in row) + (0,) for row in rows]
    bench.submit([image.import_forces(bench.records(values), bench.index(atoms.tolist()), 30)])
    got = bench.state(8)
    expected = direct.read(8)
    for part in range(3):
        assert got[part].tolist() == expected[part].tolist()


def test_import_stops_at_first_failing_position():
    bench = Bench()
    bench.load_random_atoms(4000)
    words = [5] * 1000
    records = bench.records([(1, 2, 3, 0)] * 1000)
    bench.model.read_errors.append((records + 64 * 192, records + 64 * 208))
    index = bench.index(words)
    placed = bench.submit([image.import_forces(records, index, 1000)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_READ
    assert bench.model.err_addr == bench.ring.address(placed[0])
    assert bench.state(6)[0][5].tolist() == [384, 768, 1152]
    assert bench.read("COMPLETED") == 0

    # the same reads with word 0 past ATOM_COUNT: INDEX, atom 0 untouched
    bench = Bench()
    bench.load_random_atoms(4000)
    records = bench.records([(1, 2, 3, 0)] * 1000)
    bench.model.read_errors.append((records + 64 * 192, records + 64 * 208))
    index = bench.index([4090] + list(range(1, 1000)))
    bench.submit([image.import_forces(records, index, 1000)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_INDEX
    assert not bench.state(4000)[0].any()

    # an index beat in error
    bench = Bench()
    bench.load_random_atoms(64)
    records = bench.records([(1, 0, 0, 0)] * 100)
    index = bench.index([k % 64 for k in range(100)])
    bench.model.read_errors.append((index + 128, index + 129))
    bench.submit([image.import_forces(records, index, 100)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_READ
    assert bench.model.imports[-1].cause == model.CAUSE_AXI_READ and len(bench.model.imports[-1].adds) == 64
    assert bench.state(64)[0][:, 0].tolist() == [1] * 64


def test_export_write_error():
    bench = Bench()
    bench.load_random_atoms(10)
    out = bench.alloc.alloc(image.export_bytes(5))
    bench.model.write_errors.append((out + 128, out + 160))
    placed = bench.submit([image.export_forces(out, 2, 5, clear=True)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_WRITE
    assert bench.model.err_addr == bench.ring.address(placed[0])


# -----------------------------------------------------------------------------
# Decomposition
# -----------------------------------------------------------------------------
REDUCED = {"ortho": 768, "dodecahedron": scenario.SKEWED_REDUCED_ATOMS}


def water_input(atoms, seed, shape):
    box, nlist, table_set = scenario.water_step(atoms, seed, shape=shape)
    return box, water.mark_scaled(nlist, np.random.default_rng(seed), 64), table_set


def check_layout(decomposition):
    system = decomposition.system
    owned = np.concatenate([r.owned for r in decomposition.regions])
    assert sorted(owned.tolist()) == list(range(system.count))
    listed = []
    for region in decomposition.regions:
        assert region.order[:len(region.owned)].tolist() == region.owned.tolist()
        assert len(set(region.order.tolist())) == region.count
        for neighbor, (first, count) in region.ranges.items():
            assert region.order[first:first + count].tolist() == region.halo[neighbor].tolist()
            assert np.all(decomposition.owner[region.halo[neighbor]] == neighbor)
            words = decomposition.regions[neighbor].imports[region.index]
            assert decomposition.regions[neighbor].owned[words].tolist() == region.halo[neighbor].tolist()
        i, j, c = region.nlist.flatten()
        listed += list(zip(region.order[i].tolist(), region.order[j].tolist(), c.tolist()))
    i, j, c = decomposition.nlist.flatten()
    assert sorted(listed) == sorted(zip(i.tolist(), j.tolist(), c.tolist()))


def run_decomposition(decomposition, table_set):
    bench = Bench()
    for name, value in scenario.box_register_writes(decomposition.system):
        bench.write(name, value)
    plan = halo.write_plan(bench.memory, bench.alloc, decomposition, table_set, scenario.used_slots())
    bench.submit(plan.load_descriptors())
    first = []
    for index in range(len(decomposition.regions)):
        bench.submit(plan.first_pass(index))
        assert bench.model.err_cause == 0, model.CAUSE_NAMES[bench.model.err_cause]
        first.append(bench.model.stores[-1])
    final = []
    for index in range(len(decomposition.regions)):
        bench.submit(plan.second_pass(index))
        assert bench.model.err_cause == 0, model.CAUSE_NAMES[bench.model.err_cause]
        final.append(bench.model.stores[-1])
    return first, final


def check_decomposition(box, nlist, table_set, grid):
    decomposition = halo.decompose(box, nlist, grid)
    check_layout(decomposition)
    whole = halo.whole_box_store(box, nlist, table_set)
    first, final = run_decomposition(decomposition, table_set)
    forces = halo.owned_forces(decomposition, [store.forces for store in final])
    assert np.array_equal(forces, whole.forces)
    for region, store in zip(decomposition.regions, final):
        assert not store.overflow.any() and store.overflow_known.all()
        assert not store.forces[len(region.owned):].any()
        assert store.energy == 0 and store.virial == (0,) * 6
    energy = numeric.wrap(sum(store.energy for store in first), 64)
    virial = tuple(numeric.wrap(sum(store.virial[k] for store in first), 64) for k in range(6))
    assert energy == whole.energy and virial == whole.virial
    assert all(store.energy != 0 for store in first)


@pytest.mark.parametrize("shape", ["ortho", "dodecahedron"])
@pytest.mark.parametrize("grid", [(2, 1, 1), (2, 2, 1), (4, 1, 1)])
def test_decomposition_matches_whole_box(shape, grid):
    check_decomposition(*water_input(REDUCED[shape], 11, shape), grid)


@pytest.mark.full
@pytest.mark.parametrize("shape", ["ortho", "dodecahedron"])
def test_decomposition_full_box(shape):
    check_decomposition(*water_input(4096, 1, shape), (2, 2, 1))
