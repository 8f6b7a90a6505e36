# =============================================================================
# test_top_build_lists.py : BUILD_LIST list rules, stops, state and grid registers
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from cocotbext.axi.constants import AxiResp

import vmd_env
from test_top_build import SMALL_ATOMS, SMALL_SEED, check_complete, small_layout
from vmd_env import Grid
from vmd_model import build as listbuild
from vmd_model import image, model, scenario
from vmd_model import system as water

POS_MASK    = (1 << 32) - 1
FILTER_STEP = 1 << 16

# Half-shell directions of the 26 neighbor cells
DIRECTIONS = [(dx, dy, dz) for dz in (0, 1) for dy in (-1, 0, 1) for dx in (-1, 0, 1)
              if dz > 0 or dy > 0 or (dy == 0 and dx > 0)]


# -----------------------------------------------------------------------------
# Pairs at the list cutoff across every face
# -----------------------------------------------------------------------------
def bracket(constants, start, direction):
    """Steps t along direction where the partner at t passes the filter and the one at t + 1 does not."""
    def partner(t):
        return tuple((start[k] + direction[k] * t * FILTER_STEP) & POS_MASK for k in range(3))

    def passes(t):
        return listbuild.filter_pass(constants, start, partner(t))

    low, high = 0, 3 << 13
    assert passes(low) and not passes(high), "no cutoff crossing along %s" % (direction,)
    while high - low > 1:
        middle = (low + high) // 2
        if passes(middle):
            low = middle
        else:
            high = middle
    return low, partner(low), partner(high)


def face_pairs(system, list_cutoff2, rng):
    """Atoms of pairs that cross a face in every half-shell direction, one partner just inside the filter
    and one just outside."""
    box6 = tuple(system.box_reg) + tuple(v & POS_MASK for v in system.tilt_reg)
    constants = listbuild.filter_setup(box6, list_cutoff2)
    frac = []
    pairs = []
    for direction in DIRECTIONS:
        middle = [int(v) for v in rng.integers(1 << 30, 3 << 30, size=3)]
        steps, _, _ = bracket(constants, middle, direction)
        start = [(middle[k] if direction[k] == 0 else -direction[k] * (steps // 2) * FILTER_STEP) & POS_MASK
                 for k in range(3)]
        _, inside, outside = bracket(constants, start, direction)
        base = len(frac)
        frac += [start, inside, outside]
        pairs.append((base, base + 1, base + 2))
    return np.array(frac, dtype=np.int64), pairs


async def faces_case(env, system, grid, list_cutoff2, label):
    rng = np.random.default_rng(env.seed)
    frac, pairs = face_pairs(system, list_cutoff2, rng)
    atoms = vmd_env.random_system(len(frac) + 60, system.box_reg, rng, system.tilt_reg)
    count = atoms.count
    atoms = replace(atoms, frac=np.concatenate([frac, atoms.frac[len(frac):].astype(np.int64)]).astype(np.uint32))
    layout = vmd_env.bin_system(atoms, grid)
    step = await vmd_env.built_step(env, layout, list_cutoff2, excl=False, label=label)
    check_complete(env, step, layout, list_cutoff2)

    # store index of every constructed atom
    where = np.empty(count, dtype=np.int64)
    where[layout.order] = np.arange(count)
    i, j, _ = step.nlist.flatten()
    listed = set(zip(np.minimum(i, j).tolist(), np.maximum(i, j).tolist()))
    for direction, (start, inside, outside) in zip(DIRECTIONS, pairs):
        a, b, c = (int(where[k]) for k in (start, inside, outside))
        assert (min(a, b), max(a, b)) in listed, "%s: pair just inside the cutoff along %s not listed" % (
            label, direction)
        assert (min(a, c), max(a, c)) not in listed, "%s: pair just outside the cutoff along %s listed" % (
            label, direction)


@cocotb.test()
async def pairs_at_cutoff_across_faces(dut):
    """Pairs one filter step inside and outside the list cutoff across every face, cube and skewed box."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed)
    list_cutoff2 = vmd_env.cutoff2_register(0.62)

    cube = vmd_env.random_system(1, (int(2.1 / 2.0 ** -24),) * 3, rng)
    await faces_case(env, cube, Grid((3, 3, 3), 1), list_cutoff2, "faces of a cube")

    box_reg, tilt_reg = water.shape_registers("dodecahedron", 24.0)
    skewed = vmd_env.random_system(1, box_reg, rng, tilt_reg)
    assert skewed.within_limits(vmd_env.cutoff_nm(list_cutoff2))
    await faces_case(env, skewed, vmd_env.grid_for(skewed, 0.62, 1), list_cutoff2, "faces of a dodecahedron")
    await env.finish()


# -----------------------------------------------------------------------------
# Exclusion rows and cell order
# -----------------------------------------------------------------------------
def word(pair_class, partner):
    return pair_class << vmd_env.WORD_CLASS_LSB | partner


def named_partner_rows(layout):
    """Rows of the topology with words added for two i atoms, the classes those words must give, and a
    named partner past the cutoff."""
    system = layout.system
    count = system.count
    home = layout.home
    positions = system.positions_nm()

    def distance(a, b):
        delta = positions[a] - positions[b]
        delta -= system.box_nm * np.rint(delta / system.box_nm)
        return float(np.sqrt(delta @ delta))

    # i atoms with a later atom of their own cell and a halo atom of their half shell, both left normal by
    # the topology
    topology = system.excluded | system.scaled14
    chosen = []
    for a in np.flatnonzero(home).tolist():
        free = [b for b in range(count) if (min(a, b), max(a, b)) not in topology and b != a]
        own = [b for b in free if b > a and (layout.cell_of[b] == layout.cell_of[a]).all() and distance(a, b) < 0.3]
        halo = [b for b in free if not home[b] and distance(a, b) < 0.3
                and vmd_env.candidate_mask(layout, np.array([a]), np.array([b]))[0]]
        far = [b for b in free if distance(a, b) > 0.6]
        if own and halo and far:
            chosen.append((a, own[0], halo[0], far[0]))
        if len(chosen) == 2:
            break
    assert len(chosen) == 2, "no atoms with partners of every kind"

    (a, own, halo, far), (c, own2, halo2, _) = chosen
    extra = {
        a: [word(2, own), word(0, count + 5), word(1, halo), word(2, far), word(0, 0x3FFF)],
        c: [word(2, own2), word(1, own2), word(1, halo2), word(2, halo2)],
    }
    expected = {(a, own): 2, (a, halo): 1, (c, own2): 2, (c, halo2): 1}
    return vmd_env.exclusion_words(system, count, extra), expected, (a, far)


@cocotb.test()
async def exclusion_rows_named_partners(dut):
    """Row words naming a partner in the own cell, in a halo cell, past the cutoff and twice."""
    env = await vmd_env.make_env(dut)
    layout = small_layout(Grid((4, 4, 4), 1, (False, True, True), lo=(1, 0, 0), hi=(2, 3, 3)))
    list_cutoff2 = vmd_env.cutoff2_register(0.38)
    rows, expected, (a, far) = named_partner_rows(layout)
    step = await vmd_env.built_step(env, layout, list_cutoff2, rows=rows, label="named partners")
    check_complete(env, step, layout, list_cutoff2)
    i, j, classes = step.nlist.flatten()
    found = {(int(p), int(q)): int(k) for p, q, k in zip(i, j, classes)}
    for pair, pair_class in expected.items():
        assert found.get(pair) == pair_class, "pair %s listed with class %s, row names class %d" % (
            pair, found.get(pair), pair_class)
    assert (a, far) not in found and (far, a) not in found, "a row partner past the cutoff was listed"
    await env.finish()


@cocotb.test()
async def cells_out_of_order_with_halo_block(dut):
    """Home cells in a shuffled store order, with the halo cells in one block between them."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed)
    grid = Grid((4, 4, 4), 1, (False, True, True), lo=(1, 0, 0), hi=(2, 3, 3))
    cells = np.arange(grid.cells)
    home_cells = [c for c in cells.tolist() if grid.is_home(np.array(grid.coords(c)))]
    halo_cells = [c for c in cells.tolist() if c not in home_cells]
    shuffled = rng.permutation(home_cells).tolist()
    middle = len(shuffled) // 2
    order = shuffled[:middle] + halo_cells + shuffled[middle:]

    system = vmd_env.water_system(SMALL_ATOMS, SMALL_SEED)
    flat = grid.index(vmd_env.cell_coords(system.frac, grid.size))
    members = [np.flatnonzero(flat == c) for c in range(grid.cells)]
    layout = vmd_env.layout_from_members(system, grid, members, order)
    list_cutoff2 = vmd_env.cutoff2_register(0.38)
    step = await vmd_env.built_step(env, layout, list_cutoff2, label="shuffled cells")
    check_complete(env, step, layout, list_cutoff2)
    await env.finish()


# -----------------------------------------------------------------------------
# Capacity
# -----------------------------------------------------------------------------
@cocotb.test()
async def capacity_met_and_passed(dut):
    """Capacity exactly the list, one word short of it, and zero."""
    env = await vmd_env.make_env(dut)
    layout = small_layout(Grid((3, 3, 3), 1))
    list_cutoff2 = vmd_env.cutoff2_register(0.45)
    step = await vmd_env.built_step(env, layout, list_cutoff2, label="ample capacity")
    words = 2 * step.nlist.count + step.nlist.npairs

    step = await vmd_env.built_step(env, layout, list_cutoff2, capacity=words, label="exact capacity")
    assert 2 * step.nlist.count + step.nlist.npairs == words

    for capacity in (words - 1, 0):
        buffers = vmd_env.write_build_inputs(env, layout, capacity)
        descs = [image.fence(False), vmd_env.build_descriptor(buffers), image.fence(True)]
        await vmd_env.expect_stop(env, descs, vmd_env.CAUSE_LIST_FULL, 1, vmd_env.build_timeout(env, layout))
        vmd_env.check_list_memory(env, buffers)
        assert not (await env.reg("LOADED")) & vmd_env.LOADED_LIST
    await env.finish()


# -----------------------------------------------------------------------------
# Abort, reset and the built-list state
# -----------------------------------------------------------------------------
async def start_build(env, layout, list_cutoff2):
    """Hand over LOAD_ATOMS, BUILD_LIST and FENCE; the model stops before BUILD_LIST, which will be cut."""
    capacity = vmd_env.capacity_bound(layout, list_cutoff2)
    buffers = vmd_env.write_build_inputs(env, layout, capacity)
    await env.set_box(layout.system.box_reg, env.box_tilt(layout.system))
    await vmd_env.set_grid(env, layout.grid, list_cutoff2)
    descs = [image.load_atoms(buffers.atoms, layout.count), vmd_env.build_descriptor(buffers), image.fence(True)]
    writes = len(env.write_log)
    await env.submit(descs, model_stop=1)
    start = env.cycle
    while not any(buffers.list <= address < buffers.list + 2 * capacity for address, _ in env.write_log[writes:]):
        assert env.cycle - start < vmd_env.build_timeout(env, layout), "the build wrote no list"
        await ClockCycles(env.dut.clk, 8)
    await ClockCycles(env.dut.clk, 400)
    status = await env.reg("STATUS")
    assert status & model.STATUS_BUSY, "the build ended before the cut (STATUS 0x%x)" % status


async def clean_step(env, layout, list_cutoff, cutoff, label):
    cutoff2 = vmd_env.cutoff2_register(cutoff)
    await env.write_reg("CUTOFF2", cutoff2)
    await vmd_env.built_step(env, layout, vmd_env.cutoff2_register(list_cutoff), vmd_env.build_tables(cutoff2),
                             label=label)


@cocotb.test()
async def abort_mid_build_then_step(dut):
    """CTRL.ABORT while lists are written, then a clean build and run."""
    env = await vmd_env.make_env(dut)
    layout = small_layout(Grid((3, 3, 3), 1))
    await start_build(env, layout, vmd_env.cutoff2_register(0.5))
    await env.abort()
    await env.wait_irq(20000)
    await env.wait_status(lambda s: not s & model.STATUS_ABORT_BUSY, 20000, "abort")
    await env.clear_irq(model.IRQ_ABORT)
    await env.check_registers(vmd_env.BUILD_REGISTERS)
    await clean_step(env, layout, 0.5, 0.45, "build after abort")
    await env.finish()


@cocotb.test()
async def reset_mid_build_then_step(dut):
    """Reset while lists are written, with a register read in the first cycle after it, then a clean step."""
    env = await vmd_env.make_env(dut)
    layout = small_layout(Grid((3, 3, 3), 1))
    await start_build(env, layout, vmd_env.cutoff2_register(0.5))

    async def first_read():
        return await env.axil.read(model.OFFSET["GRID_SIZE"], 4)

    task, handshake = await env.reset(cycles=12, first_access=first_read)
    resp = await task
    assert handshake["ar"], "first-cycle read not accepted in that cycle"
    expected, _, _ = env.model.read(model.OFFSET["GRID_SIZE"])
    assert resp.resp == AxiResp.OKAY and int.from_bytes(resp.data, "little") == expected
    await env.wait_sweep()
    for name in vmd_env.GRID_NAMES + ("LIST_NLISTS", "LIST_NPAIRS", "LOADED"):
        await env.check_reg(name)
    await env.write_reg("IRQ_ENABLE", model.IRQ_FENCE | model.IRQ_ERROR | model.IRQ_ABORT)
    await clean_step(env, layout, 0.5, 0.45, "build after reset")
    await env.finish()


@cocotb.test()
async def build_registers_written_while_building(dut):
    """Grid, box and list cutoff rewritten while a build runs: the build keeps the values it sampled."""
    env = await vmd_env.make_env(dut)
    layout = small_layout(Grid((4, 4, 4), 1, (False, True, True)))
    list_cutoff2 = vmd_env.cutoff2_register(0.38)
    capacity = vmd_env.capacity_bound(layout, list_cutoff2)
    buffers = vmd_env.write_build_inputs(env, layout, capacity)
    await env.set_box(layout.system.box_reg)
    await vmd_env.set_grid(env, layout.grid, list_cutoff2)
    writes = len(env.write_log)
    await env.submit([image.load_atoms(buffers.atoms, layout.count), vmd_env.build_descriptor(buffers),
                      image.fence(True)])
    start = env.cycle
    while not any(buffers.list <= address < buffers.list + 2 * capacity for address, _ in env.write_log[writes:]):
        assert env.cycle - start < vmd_env.build_timeout(env, layout), "the build wrote no list"
        await ClockCycles(env.dut.clk, 8)

    other = Grid((3, 4, 5), 2, (True, False, True), lo=(1, 1, 1), hi=(1, 2, 3))
    await vmd_env.set_grid(env, other, vmd_env.cutoff2_register(0.2))
    await env.set_box(tuple(v // 2 for v in layout.system.box_reg), (1000, -2000, 3000))
    assert (await env.reg("STATUS")) & model.STATUS_BUSY, "the build ended before the writes"
    await env.wait_fence(vmd_env.build_timeout(env, layout))
    vmd_env.check_list_memory(env, buffers)
    await env.check_registers(vmd_env.BUILD_REGISTERS + vmd_env.GRID_NAMES)
    await env.finish()


@cocotb.test()
async def built_list_state(dut):
    """RUN_PAIRS built without a list, after a failed build, and with the list kept through LOAD_ATOMS and abort."""
    env = await vmd_env.make_env(dut)
    layout = small_layout(Grid((3, 3, 3), 1))
    cutoff2 = vmd_env.cutoff2_register(0.45)
    list_cutoff2 = vmd_env.cutoff2_register(0.5)
    table_set = vmd_env.build_tables(cutoff2)
    await env.write_reg("CUTOFF2", cutoff2)
    inputs = await env.write_inputs(layout.system, table_set, [])
    await env.submit(scenario.load_descriptors(inputs, layout.count, layout.system.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)

    # no list yet
    await vmd_env.expect_stop(env, [image.fence(False), vmd_env.run_built(), image.fence(True)],
                              model.CAUSE_NOT_LOADED, 1)

    # a good build, then LOAD_ATOMS and an abort keep it
    step = await vmd_env.built_step(env, layout, list_cutoff2, label="first build")
    await env.submit([image.load_atoms(inputs.atoms, layout.count), image.fence(True)])
    await env.wait_fence(20000)
    assert (await env.check_reg("LOADED")) & vmd_env.LOADED_LIST, "LOAD_ATOMS dropped the built list"
    await env.abort()
    await env.wait_irq(20000)
    await env.wait_status(lambda s: not s & model.STATUS_ABORT_BUSY, 20000, "abort")
    await env.clear_irq(model.IRQ_ABORT)
    assert (await env.check_reg("LOADED")) & vmd_env.LOADED_LIST, "an abort dropped the built list"
    await env.submit([vmd_env.run_built(), image.store_forces(inputs.store), image.fence(True)])
    await env.wait_fence(env.step_timeout(step.nlist.npairs, step.nlist.npairs // 16, step.nlist.count))
    assert len(env.check_stores()) == 1
    await env.check_registers(vmd_env.BUILD_REGISTERS)

    # the held list is checked against the atom count of the run
    await vmd_env.expect_stop(env, [image.load_atoms(inputs.atoms, layout.count // 4), vmd_env.run_built(),
                                    image.fence(True)], model.CAUSE_INDEX, 1)
    assert (await env.check_reg("LOADED")) & vmd_env.LOADED_LIST, "an error stop of a run dropped the built list"
    await env.submit([image.load_atoms(inputs.atoms, layout.count), image.fence(True)])
    await env.wait_fence(20000)

    # a build that fails drops the list
    buffers = vmd_env.write_build_inputs(env, layout, 0)
    await vmd_env.expect_stop(env, [vmd_env.build_descriptor(buffers), image.fence(True)],
                              vmd_env.CAUSE_LIST_FULL, 0)
    await vmd_env.expect_stop(env, [vmd_env.run_built(), image.fence(True)], model.CAUSE_NOT_LOADED, 0)
    await env.finish()


# -----------------------------------------------------------------------------
# Grid registers
# -----------------------------------------------------------------------------
@cocotb.test()
async def grid_registers_access(dut):
    """Reset values, read-write with byte strobes, reserved bits, and the read-only counts."""
    env = await vmd_env.make_env(dut)
    rng = env.rng
    for name in vmd_env.GRID_NAMES + ("LIST_NLISTS", "LIST_NPAIRS", "LOADED"):
        await env.check_reg(name)
    for name in vmd_env.GRID_NAMES:
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32), rng.getrandbits(32)):
            await env.write_reg(name, value)
            await env.check_reg(name)
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0xE, 0x7):
            await env.write_reg(name, rng.getrandbits(32), strobe=strobe)
            await env.check_reg(name)
    for name in ("LIST_NLISTS", "LIST_NPAIRS"):
        before = await env.reg(name)
        await env.write_reg(name, ~before & 0xFFFFFFFF)
        assert await env.reg(name) == before, "%s changed on a write" % name
    await env.finish()


def range_cases():
    """(grid, whether RANGE) for each rule at and past its boundary."""
    cases = [
        (Grid((0, 3, 3), 1), True), (Grid((3, 0, 3), 1), True), (Grid((3, 3, 0), 1), True),
        (Grid((65, 3, 3), 1), True), (Grid((3, 65, 3), 1), True), (Grid((3, 3, 65), 1), True),
        (Grid((64, 64, 1), 1, (True, True, False)), False),
        (Grid((16, 16, 16), 2), False),
        (Grid((41, 10, 10), 1), True),
        (Grid((3, 3, 3), 0), True), (Grid((5, 5, 5), 3), True), (Grid((5, 5, 5), 2), False),
        (Grid((1, 1, 1), 1, (False, False, False)), False),
        (Grid((2, 2, 2), 2, (False, False, False)), False),
    ]
    for axis in range(3):
        for reach in (1, 2):
            size = [2 * reach + 1] * 3
            size[axis] = 2 * reach
            cases.append((Grid(tuple(size), reach), True))
            size[axis] = 2 * reach + 1
            cases.append((Grid(tuple(size), reach), False))
        hi = [2, 2, 2]
        hi[axis] = 3
        cases.append((Grid((3, 3, 3), 1, hi=tuple(hi)), True))
        lo = [0, 0, 0]
        lo[axis] = 3
        cases.append((Grid((3, 3, 3), 1, lo=tuple(lo)), True))
        lo[axis] = 2
        hi = [2, 2, 2]
        hi[axis] = 1
        cases.append((Grid((3, 3, 3), 1, lo=tuple(lo), hi=tuple(hi)), False))
    return cases


@cocotb.test()
async def grid_range_checks(dut):
    """RANGE for every grid rule past its boundary, and a build at the boundary."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed)
    system = vmd_env.random_system(48, (int(1.5 / 2.0 ** -24),) * 3, rng)
    list_cutoff2 = vmd_env.cutoff2_register(0.3)
    atoms = scenario.write_atoms(env.memory, env.alloc, system.frac, system.types, system.charges)
    await env.submit([image.load_atoms(atoms, system.count), image.fence(True)])
    await env.wait_fence(20000)
    await env.set_box(system.box_reg)
    for grid, fails in range_cases():
        # the cell table of an invalid grid is sized for a valid one, so that only the registers fail
        size = tuple(min(max(n, 1), 64) for n in grid.size)
        binned = Grid(size, 1, (False, False, False))
        layout = vmd_env.bin_system(system, binned)
        layout = vmd_env.CellLayout(layout.system, layout.order, grid, layout.table, layout.cell_of)
        buffers = vmd_env.write_build_inputs(env, layout, 4096)
        await vmd_env.set_grid(env, grid, list_cutoff2)
        descs = [image.fence(False), vmd_env.build_descriptor(buffers), image.fence(True)]
        if fails:
            await vmd_env.expect_stop(env, descs, model.CAUSE_RANGE, 1)
        else:
            await vmd_env.run_build(env, descs, 40000 + 16 * grid.cells)
            vmd_env.check_list_memory(env, buffers)
            await env.check_registers(vmd_env.BUILD_REGISTERS)
        env.log.info("grid %s R=%d periodic %s window %s-%s: %s", grid.size, grid.reach, grid.periodic, grid.lo,
                     grid.hi, "RANGE" if fails else "built")
    await env.finish()
