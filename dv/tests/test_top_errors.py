# =============================================================================
# test_top_errors.py : every error cause, its report and the recovery
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import vmd_env
from vmd_model import image, model, scenario
from vmd_model import system as water

ATOMS = 512
HEADER = 0xC000
LONG_PAIRS = 12000


async def expect_error(env, descs, cause, failing):
    """Hand over descs, wait for the error interrupt, check the report, abort."""
    placed = await env.submit(descs)
    assert env.model.err_cause == cause, "model gives %s, the case wants %s" % (
        model.CAUSE_NAMES[env.model.err_cause], model.CAUSE_NAMES[cause])
    assert env.model.err_addr == env.ring.address(placed[failing])
    await env.wait_irq(200000)
    await env.wait_status(lambda s: s & model.STATUS_STOPPED, 20000, "stop")
    for name in ("ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "IRQ_STATUS", "COMPLETED", "STATUS"):
        await env.check_reg(name)
    await env.clear_irq(model.IRQ_ERROR)
    await env.abort()
    await env.wait_irq(20000)
    await env.wait_status(lambda s: not s & (model.STATUS_ABORT_BUSY | model.STATUS_STOPPED), 20000, "abort")
    await env.check_registers(("ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "IRQ_STATUS", "STATUS",
                               "LOADED", "ATOM_COUNT"))
    await env.clear_irq(model.IRQ_ABORT)
    env.clear_errors()
    env.log.info("%s reported and cleared", model.CAUSE_NAMES[cause])


async def setup(dut, seed=41):
    env = await vmd_env.make_env(dut)
    box, nlist, table_set = vmd_env.water_case(ATOMS, seed)
    short = water.NeighborList(nlist.lists[:30])
    buffers = await env.write_inputs(box, table_set, [short])
    await env.set_box(box.box_reg)
    return env, box, short, table_set, buffers


async def load(env, box, buffers):
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)


def words_list(env, words):
    return scenario.write_words(env.memory, env.alloc, np.array(words, dtype=np.uint16))


@cocotb.test()
async def decode_errors(dut):
    """BAD_OPCODE, RESERVED, MISALIGNED, RANGE and NOT_LOADED, each in the middle of a ring."""
    env, box, short, table_set, buffers = await setup(dut)
    atoms, slot0, types, store = buffers.atoms, buffers.slots[0], buffers.types, buffers.store
    run = image.run_pairs(*buffers.lists[0])

    # nothing is loaded yet
    await expect_error(env, [image.fence(False), image.store_forces(store), image.fence(True)],
                       model.CAUSE_NOT_LOADED, 1)
    await expect_error(env, [run, image.fence(True)], model.CAUSE_NOT_LOADED, 0)
    await load(env, box, buffers)

    cases = [
        (image.descriptor(0x0C), model.CAUSE_BAD_OPCODE),
        (image.descriptor(0x00), model.CAUSE_BAD_OPCODE),
        (image.descriptor(0xFF, irq=True), model.CAUSE_BAD_OPCODE),
        (image.Descriptor(image.fence(True).word | (1 << image.CLEAR_BIT)), model.CAUSE_RESERVED),
        (image.Descriptor(image.fence(False).word | (1 << 255)), model.CAUSE_RESERVED),
        (image.Descriptor(image.load_atoms(atoms, box.count).word | (5 << image.NPAIRS_LSB)), model.CAUSE_RESERVED),
        (image.Descriptor(run.word | (1 << image.IRQ_BIT)), model.CAUSE_RESERVED),
        (image.Descriptor(image.store_forces(store).word | (1 << 12)), model.CAUSE_RESERVED),
        (image.Descriptor(image.load_table(0, slot0).word | (1 << 23)), model.CAUSE_RESERVED),
        (image.load_table(0, slot0 + 32), model.CAUSE_MISALIGNED),
        (image.store_forces(store + 8), model.CAUSE_MISALIGNED),
        (image.load_types(types + 1, box.ntypes), model.CAUSE_MISALIGNED),
        (image.load_atoms(atoms, 0), model.CAUSE_RANGE),
        (image.load_atoms(atoms, env.cfg["capacity"] + 1), model.CAUSE_RANGE),
        (image.load_table(8, slot0), model.CAUSE_RANGE),
        (image.load_types(types, 0), model.CAUSE_RANGE),
        (image.load_types(types, 65), model.CAUSE_RANGE),
        (image.run_pairs(buffers.lists[0][0], 1 << 28, 0), model.CAUSE_RANGE),
        (image.run_pairs(buffers.lists[0][0], (1 << 28) - 16, 1), model.CAUSE_RANGE),
    ]
    for desc, cause in cases:
        await expect_error(env, [image.fence(False), desc, image.fence(True)], cause, 1)

    # a class map whose slot 7 was never loaded
    await env.write_reg("CLASS_MAP", 0x005F7015)
    await expect_error(env, [run, image.fence(True)], model.CAUSE_NOT_LOADED, 0)
    await env.write_reg("CLASS_MAP", scenario.DEFAULT_CLASS_MAP)

    # the ring still works
    await env.submit([run, image.store_forces(store), image.fence(True)])
    await env.wait_fence(env.step_timeout(short.npairs, 200))
    env.check_stores()
    await env.finish()


@cocotb.test()
async def list_errors(dut):
    """INDEX, LIST_FORMAT and LIST_COUNT, and the earlier of two errors."""
    env, box, short, table_set, buffers = await setup(dut)
    await load(env, box, buffers)
    n = box.count
    cases = [
        ([HEADER | 1, 2, 5, n], 1, 2, model.CAUSE_INDEX),
        ([HEADER | 1, 1, 5, HEADER | n, 0], 2, 1, model.CAUSE_INDEX),
        ([0x8001, 1, 5], 1, 1, model.CAUSE_LIST_FORMAT),
        ([HEADER | 1, 2, 5, HEADER | 6], 1, 2, model.CAUSE_LIST_FORMAT),
        ([HEADER | 1, 3, 5, 6, 7], 1, 2, model.CAUSE_LIST_COUNT),
        ([HEADER | 1, 1, 5, HEADER | 2, 2, 6, 7], 2, 2, model.CAUSE_LIST_COUNT),
        ([HEADER | 1, 1, 5], 1, 3, model.CAUSE_LIST_COUNT),
    ]
    for words, count, npairs, cause in cases:
        run = image.run_pairs(words_list(env, words), count, npairs)
        await expect_error(env, [image.fence(False), run, image.fence(True)], cause, 1)

    # a list error before a bad opcode: the earlier descriptor is reported
    run = image.run_pairs(words_list(env, [HEADER | 1, 1, n + 3]), 1, 1)
    await expect_error(env, [run, image.descriptor(0x0C), image.fence(True)], model.CAUSE_INDEX, 0)

    # a long good list in front of a short bad one
    good = image.run_pairs(*buffers.lists[0])
    bad = image.run_pairs(words_list(env, [HEADER | 2, 1, 0xC003]), 1, 1)
    await expect_error(env, [good, bad, image.fence(True)], model.CAUSE_LIST_FORMAT, 1)
    await env.finish()


@cocotb.test()
async def axi_errors(dut):
    """SLVERR and DECERR on descriptor, list, table and atom reads and on the store."""
    env, box, short, table_set, buffers = await setup(dut)
    await load(env, box, buffers)
    run = image.run_pairs(*buffers.lists[0])
    address = buffers.lists[0][0]

    # list read
    env.inject_read_error(address + 64, address + 128, vmd_env.RESP_SLVERR)
    await expect_error(env, [image.fence(False), run, image.fence(True)], model.CAUSE_AXI_READ, 1)

    # store write
    env.inject_write_error(buffers.store + 1024, buffers.store + 1088, vmd_env.RESP_SLVERR)
    await expect_error(env, [run, image.store_forces(buffers.store), image.fence(True)], model.CAUSE_AXI_WRITE, 1)

    # descriptor fetch: the beat of ring entries 2 and 3, handed over on their own
    await env.submit([image.fence(False), image.fence(True)])
    await env.wait_fence(4000)
    beat = env.ring.address(2)
    env.inject_read_error(beat, beat + 64, vmd_env.RESP_DECERR)
    await expect_error(env, [image.fence(False), image.fence(True)], model.CAUSE_AXI_READ, 0)

    # table load cut short: slot 2 is marked not loaded
    slot2 = buffers.slots[2]
    env.inject_read_error(slot2 + 4096, slot2 + 4160, vmd_env.RESP_DECERR)
    await expect_error(env, [image.load_table(2, slot2), image.fence(True)], model.CAUSE_AXI_READ, 0)
    assert not env.model.slot_loaded[2]
    await expect_error(env, [run, image.fence(True)], model.CAUSE_NOT_LOADED, 0)

    # atom load cut short
    env.inject_read_error(buffers.atoms + 2048, buffers.atoms + 2112, vmd_env.RESP_SLVERR)
    await expect_error(env, [image.load_atoms(buffers.atoms, box.count), image.fence(True)],
                       model.CAUSE_AXI_READ, 0)

    # reload everything and run
    await load(env, box, buffers)
    store = env.alloc.alloc(scenario.store_size(box.count))
    env.prepare_store(store, box.count)
    await env.submit([run, image.store_forces(store), image.fence(True)])
    await env.wait_fence(env.step_timeout(short.npairs, 200))
    env.check_stores()
    await env.finish()


# -----------------------------------------------------------------------------
# List read error of a later run
# -----------------------------------------------------------------------------
def record_error_beats(env):
    """Log the cycle of every error beat that the memory returns."""
    answer = env.read_response
    cycles = []

    def logged(address):
        resp = answer(address)
        if resp != vmd_env.RESP_OKAY:
            cycles.append(env.cycle)
        return resp

    env.read_response = logged
    return cycles


async def compare_registers(env, names):
    """Mismatches against the model, logged and returned rather than raised."""
    wrong = []
    for name in names:
        value = await env.reg(name)
        expected, mask, _ = env.model.read(model.OFFSET[name])
        if value & mask != expected & mask:
            wrong.append("%s reads 0x%x, expected 0x%x" % (name, value, expected))
            env.log.error(wrong[-1])
    return wrong


async def poll_issue(env, timeout):
    """CNT_ISSUE samples, each with the cycle its read started, until irq."""
    samples = []
    start = env.cycle
    while not (env.dut.irq.value.is_resolvable and int(env.dut.irq.value)):
        began = env.cycle
        samples.append((began, await env.reg("CNT_ISSUE")))
        assert env.cycle - start < timeout, "no error stop within %d cycles" % timeout
        await ClockCycles(env.dut.clk, 4)
    return samples


async def later_run_list_error(dut, resp, seed):
    env, box, short, table_set, buffers = await setup(dut, seed)
    await load(env, box, buffers)
    _, nlist, _ = vmd_env.water_case(ATOMS, seed)
    rng = np.random.default_rng(seed)
    lists = water.shuffle_lists(nlist, rng).lists
    first = vmd_env.leading_lists(water.NeighborList(lists), LONG_PAIRS)
    rest = lists[first.count:]
    later = [water.NeighborList(rest[k * 4:(k + 1) * 4]) for k in range(3)]
    runs = [first] + later
    written = [scenario.write_list(env.memory, env.alloc, run) for run in runs]
    failing = written[2][0]
    env.inject_read_error(failing, failing + 64, resp)
    error_cycles = record_error_beats(env)

    # four runs back to back, the third with an error on its first list beat
    await env.write_reg("CNT_CTRL", 1)
    descs = [image.run_pairs(*entry) for entry in written]
    descs += [image.store_forces(buffers.store), image.fence(True)]
    placed = await env.submit(descs)
    assert env.model.err_cause == model.CAUSE_AXI_READ
    assert env.model.err_addr == env.ring.address(placed[2])
    samples = await poll_issue(env, env.step_timeout(sum(r.npairs for r in runs), 400))
    assert error_cycles, "no error beat was returned"
    during = [value for began, value in samples if began > error_cycles[0]]
    env.log.info("error beat at cycle %d, CNT_ISSUE %s after it, first run %d pairs", error_cycles[0],
                 during[:1], first.npairs)
    assert during and during[0] < first.npairs, "the first run had finished issuing before the error beat"

    # the report names the third run; every mismatch is kept so that the recovery still runs
    await env.wait_status(lambda s: s & model.STATUS_STOPPED, 20000, "stop")
    wrong = await compare_registers(env, ("ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "IRQ_STATUS",
                                          "COMPLETED", "STATUS"))
    issued = await env.reg("CNT_ISSUE")
    before = first.npairs + later[0].npairs
    if issued != before:
        wrong.append("CNT_ISSUE %d after the stop, the two runs before the failing one hold %d" % (issued, before))
        env.log.error(wrong[-1])
    await env.clear_irq(model.IRQ_ERROR)

    # abort, then a new ring with the same runs must be bit-exact
    await env.abort()
    await env.wait_irq(20000)
    await env.wait_status(lambda s: not s & (model.STATUS_ABORT_BUSY | model.STATUS_STOPPED), 20000, "abort")
    await env.check_registers(("ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "IRQ_STATUS", "STATUS",
                               "LOADED", "ATOM_COUNT"))
    await env.clear_irq(model.IRQ_ABORT)
    env.clear_errors()
    store = env.alloc.alloc(scenario.store_size(box.count))
    env.prepare_store(store, box.count)
    started = await env.reg("RUNS_STARTED")
    await env.submit([image.run_pairs(*entry) for entry in written] + [image.store_forces(store),
                                                                       image.fence(True)])
    await env.wait_fence(env.step_timeout(sum(r.npairs for r in runs), 400))
    assert len(env.check_stores()) == 1
    assert await env.reg("RUNS_STARTED") == started + len(runs), "RUNS_STARTED did not count the new runs"

    # whether the failing run counts as started is left open, so RUNS_STARTED is compared as a difference
    wrong += await compare_registers(env, ("RING_HEAD", "COMPLETED", "IRQ_STATUS", "ERR_CAUSE", "FLAGS", "LOADED",
                                           "ATOM_COUNT", "STATUS", "ENERGY_LO", "ENERGY_HI"))
    await env.finish()
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def third_run_slverr_while_first_issues(dut):
    """SLVERR on the list of the third of four back-to-back runs while the first still issues."""
    await later_run_list_error(dut, vmd_env.RESP_SLVERR, 43)


@cocotb.test()
async def third_run_decerr_while_first_issues(dut):
    """DECERR on the list of the third of four back-to-back runs while the first still issues."""
    await later_run_list_error(dut, vmd_env.RESP_DECERR, 44)
