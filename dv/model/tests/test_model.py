# =============================================================================
# test_model.py : transaction-level model on water boxes and rings
# =============================================================================

import time

import numpy as np
import pytest

from vmd_model import image, model, reference, scenario
from vmd_model import system as water

RING_SIZE = 64


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, build="small", ring_size=RING_SIZE):
        self.memory = image.MemoryImage()
        self.alloc = image.Allocator()
        self.model = model.VmdModel(self.memory, build)
        self.ring = scenario.Ring(self.memory, self.alloc.alloc(ring_size * 32), ring_size)
        self.write("RING_BASE_LO", self.ring.base & 0xFFFFFFFF)
        self.write("RING_BASE_HI", self.ring.base >> 32)
        self.write("RING_SIZE", ring_size)

    def write(self, name, value):
        assert self.model.write(model.OFFSET[name], value) == "OKAY"

    def read(self, name):
        value, mask, resp = self.model.read(model.OFFSET[name])
        assert resp == "OKAY"
        return value

    def set_box(self, box_reg):
        for axis, name in enumerate(("BOX_X", "BOX_Y", "BOX_Z")):
            self.write(name, box_reg[axis])

    def submit(self, descs):
        tail, placed = self.ring.put(descs)
        self.write("RING_TAIL", tail)
        return placed

    def step(self, box, table_set, lists, energy=True, virial=True):
        buffers = scenario.write_step_inputs(self.memory, self.alloc, box, table_set, lists)
        self.set_box(box.box_reg)
        self.submit(scenario.step_descriptors(buffers, box.count, box.ntypes, energy, virial))
        assert self.model.err_cause == 0, model.CAUSE_NAMES[self.model.err_cause]
        return self.model.stores[-1]


def forces_of(store):
    return store.forces.copy(), store.energy, store.virial


# -----------------------------------------------------------------------------
# Water box step
# -----------------------------------------------------------------------------
def test_step_zero_sum_and_completion(small_water):
    box, nlist, table_set = small_water
    bench = Bench()
    bench.write("IRQ_ENABLE", 1)
    store = bench.step(box, table_set, [nlist])
    assert not store.overflow.any() and store.overflow_known.all()
    assert store.forces.sum(axis=0).tolist() == [0, 0, 0]
    assert bench.read("COMPLETED") == 13
    assert bench.model.irq and bench.read("IRQ_STATUS") == 1
    assert bench.read("RUNS_STARTED") == 1
    assert bench.read("LOADED") == (1 | 2 | (0xFF << 8) | (box.ntypes << 16))
    assert bench.read("ATOM_COUNT") == box.count
    assert bench.read("RING_HEAD") == 13
    # cleared by the store
    assert bench.model.energy_total == 0
    assert bench.model.accumulators.read(box.count)[0].any() == False  # noqa: E712


def test_orderings_are_bit_identical(small_water):
    box, nlist, table_set = small_water
    rng = np.random.default_rng(3)
    first = forces_of(Bench().step(box, table_set, [nlist]))
    variants = [
        water.shuffle_lists(nlist, rng),
        water.shuffle_entries(water.swap_pairs(nlist, rng), rng),
        water.split_lists(water.shuffle_lists(nlist, rng), rng, max_length=5),
        water.add_empty_lists(water.split_lists(nlist, rng), rng, 40, box.count),
    ]
    for variant in variants:
        assert variant.pair_key_set() != [] and len(variant.pair_key_set()) == nlist.npairs
        got = forces_of(Bench().step(box, table_set, [variant]))
        assert np.array_equal(got[0], first[0])
        assert got[1:] == first[1:]
    runs = water.split_for_runs(water.shuffle_lists(nlist, rng), 3)
    got = forces_of(Bench().step(box, table_set, runs))
    assert np.array_equal(got[0], first[0]) and got[1:] == first[1:]


def test_swapped_list_matches(small_water):
    box, nlist, table_set = small_water
    i, j, c = nlist.flatten()
    swapped = water.group_pairs(j, i, c)
    first = forces_of(Bench().step(box, table_set, [nlist]))
    second = forces_of(Bench().step(box, table_set, [swapped]))
    assert np.array_equal(first[0], second[0]) and first[1:] == second[1:]


def accuracy(box, nlist, table_set, store):
    i, j, c = nlist.flatten()
    ref = reference.evaluate(box, i, j, c, reference.Physics(beta=table_set.kernels.beta), scenario.DEFAULT_CUTOFF2)
    forces = store.forces.astype(np.float64) * 2.0 ** -20
    rms = reference.force_rms_error(forces, ref.forces)
    energy = store.energy * 2.0 ** -32
    virial = np.array(store.virial, dtype=np.float64) * 2.0 ** -32
    return rms, abs(energy - ref.energy) / abs(ref.energy), np.max(np.abs(virial - ref.virial)) / np.max(
        np.abs(ref.virial)), ref


def test_small_box_accuracy(small_water):
    box, nlist, table_set = small_water
    nlist = water.mark_scaled(nlist, np.random.default_rng(1), 200)
    store = Bench().step(box, table_set, [nlist])
    rms, energy_error, virial_error, _ = accuracy(box, nlist, table_set, store)
    print("rms %.2e energy %.2e virial %.2e" % (rms, energy_error, virial_error))
    assert rms < 1e-4
    assert energy_error < 1e-5
    assert virial_error < 1e-4


@pytest.mark.full
def test_full_box_accuracy_and_speed(full_water):
    box, nlist, table_set = full_water
    bench = Bench()
    start = time.time()
    store = bench.step(box, table_set, [nlist])
    elapsed = time.time() - start
    rms, energy_error, virial_error, ref = accuracy(box, nlist, table_set, store)
    print("pairs %d inside %d model %.1f s rms %.2e energy %.2e virial %.2e" % (
        nlist.npairs, ref.pairs_inside, elapsed, rms, energy_error, virial_error))
    assert nlist.npairs > 350000
    assert elapsed < 30.0
    assert rms < 1e-4
    assert energy_error < 1e-5
    assert store.forces.sum(axis=0).tolist() == [0, 0, 0]


# -----------------------------------------------------------------------------
# Run register sets and flags
# -----------------------------------------------------------------------------
def test_energy_and_virial_flags(small_water):
    box, nlist, table_set = small_water
    store = Bench().step(box, table_set, [nlist], energy=False, virial=False)
    assert store.energy == 0 and store.virial == (0,) * 6
    assert store.forces.any()


def test_store_without_clear_keeps_sums(small_water):
    box, nlist, table_set = small_water
    bench = Bench()
    buffers = scenario.write_step_inputs(bench.memory, bench.alloc, box, table_set, [nlist])
    bench.set_box(box.box_reg)
    second = bench.alloc.alloc(scenario.store_size(box.count))
    run = image.run_pairs(*buffers.lists[0])
    descs = scenario.load_descriptors(buffers, box.count, box.ntypes)
    descs += [run, image.store_forces(buffers.store, clear=False), run, image.store_forces(second, clear=True),
              image.fence(True)]
    bench.submit(descs)
    one, two = bench.model.stores
    assert np.array_equal(two.forces, (2 * one.forces))
    assert two.energy == 2 * one.energy
    assert bench.read("COMPLETED") == len(descs)


def test_clamp_flag_and_self_pair(small_water):
    box, _, table_set = small_water
    bench = Bench()
    nlist = water.NeighborList([(5, np.array([5, 6]), np.array([0, 0]))])
    store = bench.step(box, table_set, [nlist])
    assert bench.read("FLAGS") & model.FLAG_CLAMP
    assert store.forces[5].tolist() == (-store.forces[6]).tolist()
    assert bench.model.write(model.OFFSET["FLAGS"], model.FLAG_CLAMP) == "OKAY"
    assert bench.read("FLAGS") & model.FLAG_CLAMP == 0
    assert bench.model.write(model.OFFSET["FLAGS"], 3) == "OKAY"
    assert bench.read("FLAGS") == 0


# -----------------------------------------------------------------------------
# Errors
# -----------------------------------------------------------------------------
def error_bench(small_water):
    box, nlist, table_set = small_water
    bench = Bench()
    buffers = scenario.write_step_inputs(bench.memory, bench.alloc, box, table_set, [nlist])
    bench.set_box(box.box_reg)
    bench.write("IRQ_ENABLE", 7)
    return bench, buffers


@pytest.mark.parametrize("case, cause", [
    (lambda b: image.descriptor(0x0C), model.CAUSE_BAD_OPCODE),
    (lambda b: image.descriptor(0x00), model.CAUSE_BAD_OPCODE),
    (lambda b: image.fence(True).__class__(image.fence(True).word | (1 << 9)), model.CAUSE_RESERVED),
    (lambda b: image.descriptor(image.OP_LOAD_ATOMS, count=4, address=b.atoms, extra=1 << 200),
     model.CAUSE_RESERVED),
    (lambda b: image.load_atoms(b.atoms + 16, 4), model.CAUSE_MISALIGNED),
    (lambda b: image.load_atoms(b.atoms, 0), model.CAUSE_RANGE),
    (lambda b: image.load_atoms(b.atoms, 4097), model.CAUSE_RANGE),
    (lambda b: image.load_table(8, b.slots[0]), model.CAUSE_RANGE),
    (lambda b: image.load_types(b.types, 0), model.CAUSE_RANGE),
    (lambda b: image.load_types(b.types, 65), model.CAUSE_RANGE),
    (lambda b: image.store_forces(b.store), model.CAUSE_NOT_LOADED),
    (lambda b: image.run_pairs(*b.lists[0]), model.CAUSE_NOT_LOADED),
    (lambda b: image.run_pairs(b.lists[0][0], 1 << 28, 0), model.CAUSE_RANGE),
    (lambda b: image.run_pairs(b.lists[0][0], (1 << 28) - 16, 1), model.CAUSE_RANGE),
])
def test_decode_errors(small_water, case, cause):
    bench, buffers = error_bench(small_water)
    placed = bench.submit([image.fence(False), case(buffers), image.fence(True)])
    assert bench.read("ERR_CAUSE") == cause
    assert bench.model.err_addr == bench.ring.address(placed[1])
    assert bench.read("RING_HEAD") == placed[1]
    assert bench.read("STATUS") & model.STATUS_STOPPED
    assert bench.read("IRQ_STATUS") == model.IRQ_ERROR
    assert bench.read("COMPLETED") == 1
    bench.write("CTRL", 1)
    assert bench.read("ERR_CAUSE") == 0 and bench.read("STATUS") == 0
    assert bench.read("RING_HEAD") == 0 and bench.read("RING_TAIL") == 0
    assert bench.read("IRQ_STATUS") == model.IRQ_ERROR | model.IRQ_ABORT


def list_error_case(small_water, words, count, npairs, cause):
    box, _, _ = small_water
    bench, buffers = error_bench(small_water)
    address = scenario.write_words(bench.memory, bench.alloc, np.array(words, dtype=np.uint16))
    descs = scenario.load_descriptors(buffers, box.count, box.ntypes)
    descs.append(image.run_pairs(address, count, npairs))
    placed = bench.submit(descs + [image.fence(True)])
    assert bench.read("ERR_CAUSE") == cause
    assert bench.model.err_addr == (bench.ring.address(placed[-2]) if cause else 0)
    assert bench.read("RUNS_STARTED") == 1


H = 0xC000


def test_list_errors(small_water):
    count = small_water[0].count
    list_error_case(small_water, [H | 1, 1, 2], 1, 1, model.CAUSE_NONE)
    list_error_case(small_water, [H | count, 1, 2], 1, 1, model.CAUSE_INDEX)
    list_error_case(small_water, [H | 1, 1, count], 1, 1, model.CAUSE_INDEX)
    list_error_case(small_water, [0x8001, 1, 2], 1, 1, model.CAUSE_LIST_FORMAT)
    list_error_case(small_water, [H | 1, 1, 0xC002], 1, 1, model.CAUSE_LIST_FORMAT)
    list_error_case(small_water, [H | 1, 2, 2, 3], 1, 1, model.CAUSE_LIST_COUNT)
    list_error_case(small_water, [H | 1, 1, 2, H | 2, 0], 2, 2, model.CAUSE_LIST_COUNT)

    # count raised past the lists written: the next header lies inside the list's words
    list_error_case(small_water, [H | 1, 1, 2, 0, 0], 2, 1, model.CAUSE_LIST_FORMAT)
    list_error_case(small_water, [H | 1, 1, 2, H | 2, 3, 4], 2, 1, model.CAUSE_LIST_COUNT)
    list_error_case(small_water, [H | 1, 1, 2, H | 2, 0], 2, 1, model.CAUSE_NONE)
    list_error_case(small_water, [H | 1, 0], 1, 0, model.CAUSE_NONE)
    list_error_case(small_water, [], 0, 0, model.CAUSE_NONE)


def test_axi_errors(small_water):
    box, _, _ = small_water
    bench, buffers = error_bench(small_water)
    bench.model.read_errors.append((buffers.atoms + 64, buffers.atoms + 128))
    placed = bench.submit([image.load_atoms(buffers.atoms, box.count)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_READ
    assert bench.model.err_addr == bench.ring.address(placed[0])
    assert not bench.read("LOADED") & 1
    assert bench.read("ATOM_COUNT") == box.count

    bench, buffers = error_bench(small_water)
    bench.model.write_errors.append((buffers.store + 640, buffers.store + 704))
    descs = scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.store_forces(buffers.store)]
    placed = bench.submit(descs)
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_WRITE
    assert bench.model.err_addr == bench.ring.address(placed[-1])


def test_registers_reset_and_access():
    bench = Bench()
    bench.model.reset()
    for offset, (name, access, reset, mask) in model.REGISTERS.items():
        value, fixed, resp = bench.model.read(offset)
        assert resp == "OKAY"
        if reset is not None:
            assert value == reset & fixed, name
    assert bench.model.read(0x064)[2] == "SLVERR"
    assert bench.model.write(0x0A8, 1) == "SLVERR"
    assert bench.model.read(model.OFFSET["BUILD"])[0] == 0x00100804
    bench.model.write(model.OFFSET["BOX_X"], 0x12345678, strobe=0x5)
    assert bench.read("BOX_X") == 0x00340078
    bench.model.write(model.OFFSET["RING_BASE_LO"], 0xFFFFFFFF)
    assert bench.read("RING_BASE_LO") == 0xFFFFFFC0
    bench.model.write(model.OFFSET["CLASS_MAP"], 0xFFFFFFFF)
    assert bench.read("CLASS_MAP") == 0x00FFFFFF
    bench.model.write(model.OFFSET["RING_SIZE"], 9)
    assert bench.read("RING_SIZE") == 9 and bench.model.ring_size == 8
