# =============================================================================
# test_top_ring.py : descriptor ring, doorbells and ring wrap
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import vmd_env
from test_top_abort import loaded
from vmd_model import image, model, scenario, tables


def random_loads(env, count, rng):
    """Short LOAD descriptors and FENCEs with their inputs in memory."""
    descs = []
    for _ in range(count):
        kind = rng.randrange(4)
        if kind == 0:
            atoms = rng.randrange(1, 40)
            frac = np.array([[rng.getrandbits(32) for _ in range(3)] for _ in range(atoms)], dtype=np.uint64)
            types = np.array([rng.randrange(4) for _ in range(atoms)])
            charges = np.array([rng.randrange(-4000, 4000) for _ in range(atoms)])
            descs.append(image.load_atoms(scenario.write_atoms(env.memory, env.alloc, frac, types, charges), atoms))
        elif kind == 1:
            slot = rng.randrange(8)
            segments = tables.constant_slot(rng.randrange(-1000, 1000), rng.randrange(-1000, 1000))
            descs.append(image.load_table(slot, scenario.write_slot(env.memory, env.alloc, segments)))
        elif kind == 2:
            ntypes = rng.randrange(1, 65)
            entries = [(rng.getrandbits(31), rng.getrandbits(31)) for _ in range(image.type_entry_count(ntypes))]
            descs.append(image.load_types(scenario.write_types(env.memory, env.alloc, entries), ntypes))
        else:
            descs.append(image.fence(False))
    return descs


@cocotb.test()
async def ring_wrap(dut):
    """Several doorbells on a ring of eight, wrapping three times, then a full ring."""
    env = await vmd_env.make_env(dut)
    rng = env.rng
    await env.setup_ring(size=8)
    for batch in range(6):
        descs = random_loads(env, rng.randrange(1, 7), rng) + [image.fence(True)]
        await env.submit(descs)
        await env.wait_fence(20000)
        await env.check_registers()
    # seven descriptors fill the ring up to one short of the head
    await env.submit(random_loads(env, 6, rng) + [image.fence(True)])
    await env.wait_fence(20000)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def doorbells_while_busy(dut):
    """Tail writes that each hand over one more descriptor while earlier ones run."""
    env = await vmd_env.make_env(dut)
    rng = env.rng
    await env.setup_ring(size=16)
    descs = random_loads(env, 12, rng)
    for desc in descs:
        await env.submit([desc])
    await env.submit([image.fence(True)])
    await env.wait_fence(40000)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def high_ring_address_and_odd_size(dut):
    """A ring above 4 GB, and a RING_SIZE of 9 used as 8."""
    env = await vmd_env.make_env(dut)
    rng = env.rng
    base = 0x0000_0123_4567_8000
    env.ring = scenario.Ring(env.memory, base, 8)
    await env.write_reg("RING_BASE_LO", base & 0xFFFFFFFF)
    await env.write_reg("RING_BASE_HI", base >> 32)
    await env.write_reg("RING_SIZE", 9)
    assert env.model.ring_size == 8
    for _ in range(3):
        await env.submit(random_loads(env, 4, rng) + [image.fence(True)])
        await env.wait_fence(20000)
        await env.check_registers()
    await env.finish()


@cocotb.test()
async def fence_counts(dut):
    """COMPLETED adds the descriptors since the previous FENCE, itself included."""
    env = await vmd_env.make_env(dut)
    rng = env.rng
    await env.setup_ring(size=32)
    descs = random_loads(env, 5, rng) + [image.fence(False)] + random_loads(env, 3, rng) + [image.fence(True)]
    await env.submit(descs)
    await env.wait_fence(20000)
    await env.check_reg("COMPLETED")
    assert env.model.completed == len(descs)
    await env.finish()


async def busy_through_last_run(env, buffers):
    """Hand over a RUN_PAIRS as the last descriptor and read STATUS until BUSY
    clears: BUSY is set in every read with a run in flight, and clears only
    after every pair has issued. A STORE_FORCES then gives the run's forces."""
    await env.write_reg("CNT_CTRL", 1)
    address, count, npairs = buffers.lists[0]
    await env.submit([image.run_pairs(address, count, npairs)])
    start = env.cycle
    reads_in_flight = 0

    def run_over(status):
        nonlocal reads_in_flight
        runs = status >> model.STATUS_RUNS_SHIFT & 3
        if runs:
            reads_in_flight += 1
            assert status & model.STATUS_BUSY, "STATUS 0x%x: BUSY clear with %d runs in flight after %d cycles" % (
                status, runs, env.cycle - start)
        return not status & model.STATUS_BUSY

    await env.wait_status(run_over, env.step_timeout(npairs), "last run")
    assert reads_in_flight >= 20, "only %d reads of STATUS with the run in flight" % reads_in_flight
    counters = await env.read_counters()
    assert counters["CNT_ISSUE"] == npairs, "BUSY clear at CNT_ISSUE %d of %d pairs" % (counters["CNT_ISSUE"], npairs)
    assert counters["CNT_RUN"] <= counters["CNT_BUSY"], "CNT_RUN %d above CNT_BUSY %d" % (
        counters["CNT_RUN"], counters["CNT_BUSY"])
    await ClockCycles(env.dut.clk, 64)
    assert await env.reg("CNT_RUN") == counters["CNT_RUN"], "CNT_RUN counts on with BUSY clear"
    await env.submit([image.store_forces(buffers.store), image.fence(True)])
    await env.wait_fence(20000)
    assert len(env.check_stores()) == 1
    await env.check_registers()


@cocotb.test()
async def last_run_busy(dut):
    """STATUS.BUSY stays set through a RUN_PAIRS handed over last, whose forces are then stored bit-exact."""
    env, box, nlist, table_set, buffers = await loaded(dut, 33)
    await busy_through_last_run(env, buffers)
    await env.finish()
