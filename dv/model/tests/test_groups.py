# =============================================================================
# test_groups.py : group sums, STORE_GROUPS and the float64 group energies
# =============================================================================

import random
from dataclasses import replace

import numpy as np
import pytest

from vmd_model import halo, image, model, numeric, reference, scenario
from vmd_model import system as water

from test_model import Bench

GROUP_TARGET = 1e-5
MASK64 = (1 << 64) - 1


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
class GroupBench(Bench):
    def __init__(self, build="small"):
        super().__init__(build)
        self.write("IRQ_ENABLE", 7)

    def group_store(self):
        return self.alloc.alloc(image.GROUP_BYTES)

    def stored(self, address):
        sums, spare = image.parse_group_bytes(self.memory.read(address, image.GROUP_BYTES))
        assert spare == bytes(len(spare)), "bytes 160 to 191 not zero"
        return sums

    def load(self, box, table_set, lists=()):
        buffers = scenario.write_step_inputs(self.memory, self.alloc, box, table_set, list(lists))
        self.set_box(box.box_reg)
        self.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(False)])
        assert self.model.err_cause == 0
        return buffers

    def clear_stop(self):
        self.write("CTRL", 1)
        self.ring.restart()


def grouped(box, groups):
    return water.with_groups(box, groups)


def scalar_group_sums(box, nlist, table_set, run):
    """The twenty sums of a list, pair by pair through the scalar path."""
    atoms = box.atoms()
    tables_by_slot = {slot: table_set.segments(slot) for slot in table_set.slots}
    entries = box.type_entries()
    groups = box.group_array()
    sums = [0] * numeric.GROUP_SUMS
    total = 0
    i, j, c = nlist.flatten()
    for a, b, cls in zip(i.tolist(), j.tolist(), c.tolist()):
        result = numeric.evaluate_pair(atoms[a], atoms[b], cls, run, tables_by_slot, entries)
        p = numeric.group_pair(int(groups[a]), int(groups[b]))
        sums[2 * p] += result.lennard_jones
        sums[2 * p + 1] += result.coulomb
        total += result.lennard_jones + result.coulomb
        if run.energy:
            assert result.energy == result.lennard_jones + result.coulomb
    return [numeric.wrap(v, 64) for v in sums], numeric.wrap(total, 64)


def wrapped_total(sums):
    return numeric.wrap(sum(sums), 64)


def group_step(bench, box, table_set, lists, energy=True, groups=True, clear=True):
    """Loads, runs, STORE_FORCES and STORE_GROUPS; returns the model's two results."""
    buffers = scenario.write_step_inputs(bench.memory, bench.alloc, box, table_set, lists)
    bench.set_box(box.box_reg)
    address = bench.group_store()
    bench.submit(scenario.step_descriptors(buffers, box.count, box.ntypes, energy=energy, groups=groups,
                                           clear=clear, group_store=address))
    assert bench.model.err_cause == 0, model.CAUSE_NAMES[bench.model.err_cause]
    result = bench.model.group_stores[-1]
    assert bench.stored(address) == result.sums
    return bench.model.stores[-1], result


def float_groups(box, nlist, table_set):
    i, j, c = nlist.flatten()
    return reference.evaluate(box, i, j, c, reference.Physics(beta=table_set.kernels.beta), scenario.DEFAULT_CUTOFF2)


def group_errors(result, ref):
    """Per group pair and term, the distance from float64 over the sum of the magnitudes."""
    errors = np.zeros((numeric.GROUP_PAIRS, 2))
    for p in range(numeric.GROUP_PAIRS):
        for term in range(2):
            value = result.sums[2 * p + term] * 2.0 ** -32
            scale = ref.group_magnitude[p, term]
            if scale == 0.0:
                assert value == 0.0, "group pair %d term %d: %g with no pair" % (p, term, value)
                continue
            errors[p, term] = abs(value - ref.group_energy[p, term]) / scale
    return errors


# -----------------------------------------------------------------------------
# Formats and decode
# -----------------------------------------------------------------------------
def test_group_pair_numbering():
    order = [(0, 0), (0, 1), (0, 2), (0, 3), (1, 1), (1, 2), (1, 3), (2, 2), (2, 3), (3, 3)]
    for p, (a, b) in enumerate(order):
        assert numeric.group_pair(a, b) == p and numeric.group_pair(b, a) == p
    assert model.GROUP_PAIR_INDEX.tolist() == [[0, 1, 2, 3], [1, 4, 5, 6], [2, 5, 7, 8], [3, 6, 8, 9]]


def test_descriptor_and_record_fields():
    desc = image.store_groups(0x12340, clear=True)
    assert desc.word == 0x0B | (1 << 9) | (0x12340 << 64)
    assert image.run_pairs(0x40, 3, 5, groups=True).word >> 13 & 1
    assert not image.run_pairs(0x40, 3, 5).word >> 13 & 1

    data = image.atom_image([[1, 2, 3]] * 4, [63, 0, 5, 1], [-1, 7, 0, 3], groups=[3, 0, 1, 2],
                            spare=[0xFF, 0x5A, 0, 1])
    word = [int.from_bytes(data[16 * k:16 * k + 16], "little") for k in range(4)]
    assert [w >> 102 & 3 for w in word] == [3, 0, 1, 2]
    assert [w >> 104 & 0xFF for w in word] == [0xFF, 0x5A, 0, 1]
    assert [w >> 96 & 0x3F for w in word] == [63, 0, 5, 1]
    assert image.parse_groups(data, 4).tolist() == [3, 0, 1, 2]
    frac, types, charges = image.parse_atoms(data, 4)
    assert types.tolist() == [63, 0, 5, 1] and charges.tolist() == [-1, 7, 0, 3]


def test_layout_of_the_beats():
    sums = [(-1) ** s * (s + 1) << (3 * s) for s in range(20)]
    data = image.group_bytes(sums)
    assert len(data) == 192 and data[160:] == bytes(32)
    for p in range(10):
        assert numeric.to_signed(int.from_bytes(data[16 * p:16 * p + 8], "little"), 64) == sums[2 * p]
        assert numeric.to_signed(int.from_bytes(data[16 * p + 8:16 * p + 16], "little"), 64) == sums[2 * p + 1]
    beats = [int.from_bytes(data[64 * b:64 * b + 64], "little") for b in range(3)]
    for s in range(20):
        assert (beats[s // 8] >> (64 * (s % 8))) & MASK64 == sums[s] & MASK64
    assert beats[2] >> 256 == 0
    assert image.parse_group_bytes(data)[0] == tuple(sums)


@pytest.mark.parametrize("desc, cause", [
    (image.store_groups(0x1000, extra=1 << 8), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 10), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 11), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 12), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 13), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 15), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 16), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 32), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 128), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 200), model.CAUSE_RESERVED),
    (image.store_groups(0x1000, extra=1 << 255), model.CAUSE_RESERVED),
    (image.store_groups(0x1008), model.CAUSE_MISALIGNED),
    (image.store_groups(0x1020), model.CAUSE_MISALIGNED),
    (image.store_groups(0x1001, extra=1 << 14), model.CAUSE_RESERVED),
    (image.descriptor(0x0C), model.CAUSE_BAD_OPCODE),
    (image.descriptor(image.OP_RUN_PAIRS, groups=True, extra=1 << 14), model.CAUSE_RESERVED),
    (image.descriptor(image.OP_RUN_PAIRS, groups=True, extra=1 << 15), model.CAUSE_RESERVED),
])
def test_decode_checks(desc, cause):
    bench = GroupBench()
    placed = bench.submit([image.fence(False), desc, image.fence(True)])
    assert bench.model.err_cause == cause
    assert bench.model.err_addr == bench.ring.address(placed[1])
    assert bench.model.group_stores == []
    assert bench.read("COMPLETED") == 1


def test_store_before_any_load_writes_zeros():
    bench = GroupBench()
    address = bench.group_store()
    bench.memory.write(address, bytes([0xA5]) * image.GROUP_BYTES)
    bench.submit([image.store_groups(address, clear=False), image.fence(True)])
    assert bench.model.err_cause == 0
    assert bench.memory.read(address, image.GROUP_BYTES) == bytes(image.GROUP_BYTES)
    assert bench.read("COMPLETED") == 2 and bench.read("LOADED") == 0


def test_run_bit_13_needs_the_usual_inputs(small_water):
    box, nlist, table_set = small_water
    bench = GroupBench()
    address, count, npairs = scenario.write_list(bench.memory, bench.alloc, nlist)
    bench.submit([image.run_pairs(address, count, npairs, groups=True)])
    assert bench.model.err_cause == model.CAUSE_NOT_LOADED


# -----------------------------------------------------------------------------
# Bit-exact sums
# -----------------------------------------------------------------------------
def random_system(rng, count, box_reg):
    frac = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.int64)
    c6_unit, c12_unit, c6, c12 = water.quantize_types()
    return water.System(box_reg=box_reg, frac=frac.astype(np.uint32),
                        types=rng.integers(0, len(water.TYPE_PARAMS), size=count),
                        charges=rng.integers(-4000, 4000, size=count), ntypes=len(water.TYPE_PARAMS),
                        c6_unit=c6_unit, c12_unit=c12_unit, c6=c6, c12=c12,
                        groups=rng.integers(0, 4, size=count))


def test_sums_match_the_scalar_path(small_water):
    """Random groups on a dense random box and on the water box, against the pair-by-pair path."""
    _, _, table_set = small_water
    rng = np.random.default_rng(5)
    box_reg = (40 << 20, 40 << 20, 40 << 20)
    dense = random_system(rng, 300, box_reg)
    pairs = water.half_list(dense, 0.8, include_excluded=False)
    classes = rng.choice([0, 1, 2], size=pairs.npairs, p=[0.6, 0.2, 0.2])
    i, j, _ = pairs.flatten()
    dense_list = water.group_pairs(i, j, classes)
    water_box, water_list, _ = small_water
    water_box = grouped(water_box, water.random_groups(water_box, rng))
    for box, nlist in ((dense, dense_list), (water_box, water_list)):
        for energy in (True, False):
            bench = GroupBench()
            _, result = group_step(bench, box, table_set, [nlist], energy=energy)
            run = bench.model.runs[-1].registers
            sums, total = scalar_group_sums(box, nlist, table_set, run)
            assert list(result.sums) == sums
            assert result.energy_added == total == wrapped_total(result.sums)
            assert all(result.sums), "some group pair got no energy"


def test_twenty_sums_equal_the_energy_added(small_water):
    """With energy and groups on every run, the sums add up to the trailer's energy, exactly."""
    box, nlist, table_set = small_water
    rng = np.random.default_rng(7)
    for groups in (water.solute_groups(box), water.random_groups(box, rng)):
        box_g = grouped(box, groups)
        bench = GroupBench()
        parts = water.split_for_runs(water.shuffle_lists(nlist, rng), 3)
        store, result = group_step(bench, box_g, table_set, parts)
        assert wrapped_total(result.sums) == store.energy != 0
        assert result.energy_added == store.energy
        assert result.run_end - result.run_start == 3


def test_solute_groups(small_water):
    box, nlist, table_set = small_water
    groups = water.solute_groups(box)
    assert np.count_nonzero(groups == 1) == 12 and np.count_nonzero(groups == 2) == 9
    box_g = grouped(box, groups)
    _, result = group_step(GroupBench(), box_g, table_set, [nlist])
    used = {p for p in range(10) if result.sums[2 * p] or result.sums[2 * p + 1]}
    assert used == {0, 1, 2, 4, 5, 7}


def test_groups_without_energy(small_water):
    box, nlist, table_set = small_water
    box_g = grouped(box, water.random_groups(box, np.random.default_rng(3)))
    with_energy = group_step(GroupBench(), box_g, table_set, [nlist], energy=True)
    without = group_step(GroupBench(), box_g, table_set, [nlist], energy=False)
    assert without[0].energy == 0 and with_energy[0].energy != 0
    assert without[1].sums == with_energy[1].sums
    assert np.array_equal(without[0].forces, with_energy[0].forces)


def test_run_without_groups_leaves_the_sums(small_water):
    box, nlist, table_set = small_water
    box_g = grouped(box, water.random_groups(box, np.random.default_rng(4)))
    bench = GroupBench()
    store, result = group_step(bench, box_g, table_set, [nlist], groups=False)
    assert result.sums == (0,) * 20 and result.energy_added == 0
    plain = Bench().step(box, table_set, [nlist])
    assert np.array_equal(store.forces, plain.forces) and store.energy == plain.energy
    assert store.virial == plain.virial


def test_every_atom_in_one_group(small_water):
    box, nlist, table_set = small_water
    energies = set()
    for group in range(4):
        box_g = grouped(box, np.full(box.count, group))
        store, result = group_step(GroupBench(), box_g, table_set, [nlist])
        p = numeric.group_pair(group, group)
        assert all(v == 0 for s, v in enumerate(result.sums) if s // 2 != p)
        assert result.sums[2 * p] + result.sums[2 * p + 1] == store.energy
        energies.add(result.sums[2 * p:2 * p + 2])
    assert len(energies) == 1


def test_excluded_and_14_pairs_in_every_group_pair(small_water):
    """Every class in every group pair; the class map's lanes decide each term."""
    box, nlist, table_set = small_water
    rng = np.random.default_rng(9)
    box_g = grouped(box, water.random_groups(box, rng))
    nlist = water.mark_scaled(nlist, rng, 400)
    i, j, c = nlist.flatten()
    groups = box_g.group_array()
    pair = model.GROUP_PAIR_INDEX[groups[i], groups[j]]
    for p in range(10):
        for cls in (0, 1, 2):
            assert np.count_nonzero((pair == p) & (c == cls)) > 0, (p, cls)
    bench = GroupBench()
    _, result = group_step(bench, box_g, table_set, [nlist])
    run = bench.model.runs[-1].registers
    assert list(result.sums) == scalar_group_sums(box_g, nlist, table_set, run)[0]

    # excluded pairs alone: Coulomb correction only
    excluded = water.group_pairs(i[c == 1], j[c == 1], c[c == 1])
    _, result = group_step(GroupBench(), box_g, table_set, [excluded])
    assert all(result.sums[2 * p] == 0 for p in range(10))
    assert all(result.sums[2 * p + 1] != 0 for p in range(10))


def test_orderings_give_the_same_sums(small_water):
    box, nlist, table_set = small_water
    rng = np.random.default_rng(12)
    box_g = grouped(box, water.random_groups(box, rng))
    first = group_step(GroupBench(), box_g, table_set, [nlist])[1].sums
    variants = [
        [water.shuffle_entries(water.swap_pairs(nlist, rng), rng)],
        [water.add_empty_lists(water.split_lists(water.shuffle_lists(nlist, rng), rng), rng, 30, box.count)],
        water.split_for_runs(water.swap_pairs(nlist, rng, 1.0), 4),
    ]
    for lists in variants:
        assert group_step(GroupBench(), box_g, table_set, lists)[1].sums == first


def test_lane_off_and_cutoff(small_water):
    """A lane turned off adds zero, and a pair at or beyond the cutoff adds zero to both sums."""
    box, nlist, table_set = small_water
    box_g = grouped(box, water.random_groups(box, np.random.default_rng(13)))
    bench = GroupBench()
    bench.write("CLASS_MAP", 0x005F3010)
    bench.write("CUTOFF2", 9437184)
    _, result = group_step(bench, box_g, table_set, [nlist])
    run = bench.model.runs[-1].registers
    assert list(result.sums) == scalar_group_sums(box_g, nlist, table_set, run)[0]
    batch = bench.model.evaluate(*nlist.flatten(), run)
    assert not np.any(batch.lennard_jones[nlist.flatten()[2] == 0])
    assert np.all(batch.lennard_jones[~batch.inside] == 0) and np.all(batch.coulomb[~batch.inside] == 0)
    assert np.count_nonzero(~batch.inside) > 0


def test_near_coincident_pairs_at_the_floor(small_water):
    box, _, table_set = small_water
    atoms = [5, 6, 7, 8, 9]
    box_g = grouped(box, np.arange(box.count) % 4)
    frac = box_g.frac.copy()
    for k, atom in enumerate(atoms[1:]):
        frac[atom] = frac[atoms[0]] + np.array([k + 1, 0, 0], dtype=np.uint32)
    box_g = replace(box_g, frac=frac)
    nlist = water.NeighborList([(atoms[0], np.array(atoms), np.array([0, 0, 1, 2, 0])),
                                (atoms[2], np.array(atoms[3:]), np.array([0, 2]))])
    bench = GroupBench()
    bench.write("FLOOR2", 1 << 20)
    store, result = group_step(bench, box_g, table_set, [nlist])
    assert bench.read("FLAGS") & model.FLAG_CLAMP
    assert wrapped_total(result.sums) == store.energy
    run = bench.model.runs[-1].registers
    assert list(result.sums) == scalar_group_sums(box_g, nlist, table_set, run)[0]


# -----------------------------------------------------------------------------
# STORE_GROUPS, order, errors, abort and reset
# -----------------------------------------------------------------------------
def loaded(small_water, groups=None):
    box, nlist, table_set = small_water
    box_g = grouped(box, water.random_groups(box, np.random.default_rng(21)) if groups is None else groups)
    bench = GroupBench()
    bench.load(box_g, table_set)
    address, count, npairs = scenario.write_list(bench.memory, bench.alloc, nlist)
    return bench, box_g, image.run_pairs(address, count, npairs, groups=True)


def test_clear_and_twice_in_a_row(small_water):
    bench, box, run = loaded(small_water)
    first, second, third = (bench.group_store() for _ in range(3))
    bench.submit([run, image.store_groups(first, clear=False), image.store_groups(second, clear=True),
                  image.store_groups(third, clear=True), image.fence(True)])
    assert bench.model.err_cause == 0
    one = bench.stored(first)
    assert any(one) and bench.stored(second) == one and bench.stored(third) == (0,) * 20

    # sums accumulate over runs until a clear, and a run after a clear adds to zero
    bench.submit([run, run, image.store_groups(first, clear=True), run, image.store_groups(second, clear=False),
                  image.fence(True)])
    assert bench.stored(first) == tuple(numeric.wrap(2 * v, 64) for v in one)
    assert bench.stored(second) == one
    record = bench.model.group_stores[-1]
    assert record.run_end - record.run_start == 1 and record.energy_added == wrapped_total(one)


def test_store_forces_and_groups_leave_each_other(small_water):
    bench, box, run = loaded(small_water)
    address = bench.group_store()
    store = bench.alloc.alloc(scenario.store_size(box.count))
    bench.submit([run, image.store_forces(store, clear=True), image.store_groups(address, clear=False)])
    one = bench.stored(address)
    trailer = bench.model.stores[-1]
    assert wrapped_total(one) == trailer.energy
    bench.submit([image.store_groups(address, clear=True), image.store_forces(store, clear=False)])
    assert bench.stored(address) == one
    assert bench.model.stores[-1].energy == 0 and not bench.model.stores[-1].forces.any()
    bench.submit([run, image.store_groups(address, clear=True), image.store_forces(store, clear=True)])
    assert bench.stored(address) == one and bench.model.stores[-1].energy == trailer.energy


def test_overlapped_runs_with_groups_on_one(small_water):
    box, nlist, table_set = small_water
    bench, box_g, _ = loaded(small_water)
    part_a, part_b = water.split_for_runs(nlist, 2)
    runs = [scenario.write_list(bench.memory, bench.alloc, part) for part in (part_a, part_b)]
    address = bench.group_store()
    for flags in ((True, False), (False, True), (True, True)):
        bench.submit([image.run_pairs(*runs[0], groups=flags[0]), image.run_pairs(*runs[1], groups=flags[1]),
                      image.store_groups(address)])
        expected = [0] * 20
        for part, on in zip((part_a, part_b), flags):
            if on:
                run = bench.model.runs[-1].registers
                sums = scalar_group_sums(box_g, part, table_set, run)[0]
                expected = [numeric.wrap(x + y, 64) for x, y in zip(expected, sums)]
        assert list(bench.stored(address)) == expected


def test_write_error_clears_with_clear(small_water):
    bench, box, run = loaded(small_water)
    address = bench.group_store()
    for clear in (False, True):
        bench.submit([run])
        before = list(bench.model.group_sums)
        bench.model.write_errors.append((address + 64, address + 128))
        placed = bench.submit([image.store_groups(address, clear=clear), image.fence(True)])
        assert bench.model.err_cause == model.CAUSE_AXI_WRITE
        assert bench.model.err_addr == bench.ring.address(placed[0])
        assert bench.model.group_stores[-1].cause == model.CAUSE_AXI_WRITE
        assert bench.model.group_sums == ([0] * 20 if clear else before)
        bench.model.write_errors.clear()
        bench.clear_stop()
        assert bench.model.group_sums == [0] * 20


def test_abort_and_reset_clear_the_sums(small_water):
    bench, box, run = loaded(small_water)
    bench.submit([run])
    assert any(bench.model.group_sums)
    bench.write("CTRL", 1)
    bench.ring.restart()
    assert bench.model.group_sums == [0] * 20
    address = bench.group_store()
    bench.submit([image.store_groups(address, clear=False)])
    assert bench.stored(address) == (0,) * 20
    bench.submit([run])
    bench.model.reset()
    assert bench.model.group_sums == [0] * 20


def test_group_bits_and_spare_bits_ignored_without_groups(small_water):
    """Group and ignored bits change no result of a run without groups."""
    box, nlist, table_set = small_water
    rng = np.random.default_rng(31)
    plain = Bench().step(box, table_set, [nlist])
    bench = GroupBench()
    buffers = scenario.write_step_inputs(bench.memory, bench.alloc, box, table_set, [nlist])
    bench.memory.write(buffers.atoms, image.atom_image(box.frac, box.types, box.charges,
                                                       water.random_groups(box, rng),
                                                       rng.integers(0, 256, size=box.count)))
    bench.set_box(box.box_reg)
    address = bench.group_store()
    bench.submit(scenario.step_descriptors(buffers, box.count, box.ntypes, group_store=address))
    store = bench.model.stores[-1]
    assert np.array_equal(store.forces, plain.forces) and store.energy == plain.energy
    assert bench.stored(address) == (0,) * 20


def test_region_sums_add_up_to_the_whole_box(small_water):
    box, nlist, table_set = small_water
    box_g = grouped(box, water.solute_groups(box))
    whole, whole_groups = halo.whole_box_results(box_g, nlist, table_set, groups=True)
    for grid in ((2, 1, 1), (2, 2, 1)):
        decomposition = halo.decompose(box_g, nlist, grid)
        bench = GroupBench()
        plan = halo.write_plan(bench.memory, bench.alloc, decomposition, table_set, scenario.used_slots())
        bench.set_box(box.box_reg)
        loads = plan.load_descriptors()
        totals = [0] * 20
        for index in range(len(decomposition.regions)):
            bench.submit(loads + plan.first_pass(index, groups=True))
            loads = []
            assert bench.model.err_cause == 0
            sums = bench.stored(plan.buffers[index].group_store)
            totals = [numeric.wrap(x + y, 64) for x, y in zip(totals, sums)]
        assert totals == list(whole_groups.sums)
        assert wrapped_total(totals) == whole.energy


def test_built_list_with_groups():
    from test_build import REDUCED_FORCE_CUTOFF, loaded_bench, reduced_step
    from vmd_model import build
    box, layout, local, cutoff2, table_set = reduced_step()
    bench, buffers, cells, excl = loaded_bench()
    capacity = 1 << 20
    listed = bench.alloc.alloc(2 * capacity)
    first = bench.alloc.alloc(image.GROUP_BYTES)
    second = bench.alloc.alloc(image.GROUP_BYTES)
    bench.run([build.build_descriptor(listed, capacity, cells, excl, excl=True),
               build.run_built_descriptor(groups=True), image.store_forces(buffers.store),
               image.store_groups(first)])
    assert bench.model.err_cause == 0
    built_store = bench.model.stores[-1]
    host = water.half_list(local, REDUCED_FORCE_CUTOFF)
    address, count, npairs = scenario.write_list(bench.memory, bench.alloc, host)
    bench.run([image.run_pairs(address, count, npairs, groups=True), image.store_forces(buffers.store),
               image.store_groups(second)])
    sums, _ = image.parse_group_bytes(bench.memory.read(first, image.GROUP_BYTES))
    assert sums == image.parse_group_bytes(bench.memory.read(second, image.GROUP_BYTES))[0]
    assert wrapped_total(sums) == built_store.energy != 0


def test_completed_counts_store_groups(small_water):
    bench, box, run = loaded(small_water)
    before = bench.read("COMPLETED")
    bench.submit([image.store_groups(bench.group_store()), image.store_groups(bench.group_store()),
                  image.fence(True)])
    assert bench.read("COMPLETED") == before + 3


# -----------------------------------------------------------------------------
# Float64 group energies
# -----------------------------------------------------------------------------
def test_reference_group_energies_add_up(small_water):
    box, nlist, table_set = small_water
    box_g = grouped(box, water.random_groups(box, np.random.default_rng(2)))
    ref = float_groups(box_g, nlist, table_set)
    assert abs(ref.group_energy.sum() - ref.energy) <= 1e-9 * abs(ref.energy)
    assert np.all(ref.group_magnitude >= np.abs(ref.group_energy))
    whole = float_groups(box, nlist, table_set)
    assert np.all(whole.group_energy[1:] == 0)
    assert abs(whole.group_energy[0].sum() - whole.energy) <= 1e-9 * abs(whole.energy)


@pytest.mark.parametrize("kind", ["solute", "random"])
def test_group_accuracy(small_water, kind):
    box, nlist, table_set = small_water
    groups = water.solute_groups(box) if kind == "solute" else water.random_groups(box, np.random.default_rng(8))
    box_g = grouped(box, groups)
    _, result = group_step(GroupBench(), box_g, table_set, [nlist])
    errors = group_errors(result, float_groups(box_g, nlist, table_set))
    print("%s groups: worst relative error %.2e" % (kind, errors.max()))
    assert errors.max() < GROUP_TARGET


@pytest.mark.full
@pytest.mark.parametrize("kind", ["solute", "random"])
def test_full_box_group_accuracy(full_water, kind):
    box, nlist, table_set = full_water
    groups = water.solute_groups(box) if kind == "solute" else water.random_groups(box, np.random.default_rng(8))
    box_g = grouped(box, groups)
    store, result = group_step(GroupBench(), box_g, table_set, [nlist])
    assert wrapped_total(result.sums) == store.energy
    errors = group_errors(result, float_groups(box_g, nlist, table_set))
    print("%s groups: worst relative error %.2e" % (kind, errors.max()))
    assert errors.max() < GROUP_TARGET


def test_random_rings_keep_the_invariant(small_water):
    """Random runs with and without energy and groups, stores and clears: the ledger always balances."""
    box, nlist, table_set = small_water
    rng = random.Random(17)
    bench, box_g, _ = loaded(small_water)
    parts = [scenario.write_list(bench.memory, bench.alloc, part) for part in water.split_for_runs(nlist, 6)]
    address = bench.group_store()
    store = bench.alloc.alloc(scenario.store_size(box.count))
    for _ in range(40):
        descs = []
        for _ in range(rng.randrange(1, 5)):
            descs.append(image.run_pairs(*rng.choice(parts), energy=True, groups=rng.random() < 0.7))
        descs.append(image.store_groups(address, clear=rng.random() < 0.5))
        descs.append(image.store_forces(store, clear=rng.random() < 0.5))
        bench.submit(descs)
        result = bench.model.group_stores[-1]
        assert wrapped_total(result.sums) == result.energy_added
        runs = bench.model.runs[result.run_start:result.run_end]
        expected = [0] * 20
        for run in runs:
            if run.registers.groups:
                expected = [numeric.wrap(x + y, 64) for x, y in zip(expected, run.group_sums)]
        assert list(result.sums) == expected
        trailer = bench.model.stores[-1]
        if (all(run.registers.groups for run in runs) and result.run_start == trailer.energy_start
                and result.run_end == trailer.run_mark):
            assert wrapped_total(result.sums) == trailer.energy
