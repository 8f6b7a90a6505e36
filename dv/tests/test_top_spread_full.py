# =============================================================================
# test_top_spread_full.py : water box spread alone and beside its run
# =============================================================================

import os
import time

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import vmd_env
from vmd_env import spread_charges
from vmd_model import image, scenario

# The 4,096-atom boxes run only on request:
#   make test-one T=top_spread_full VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX    = os.environ.get("VMD_FULL_BOX") == "1"
CI_ATOMS    = 768
CI_SEED     = 11
FULL_ATOMS  = 4096
FULL_SEED   = 1
RING_SEED   = 977
FIXED_READ  = 120
FIXED_WRITE = 20


async def first_handshakes(env, reads, writes, marks):
    """Cycles of the first read address into the list region and of the first write address into the store
    region, for the report when two batches differ."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if "list" not in marks and int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            if reads[0] <= int(dut.m_axi_araddr.value) < reads[1]:
                marks["list"] = env.cycle
        if "store" not in marks and int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            if writes[0] <= int(dut.m_axi_awaddr.value) < writes[1]:
                marks["store"] = env.cycle


async def watched_ring(env, descs, timeout, buffers, atoms):
    """timed_ring with the first list read and the first store write, in cycles from the start of the batch."""
    address, count, npairs = buffers.lists[0]
    marks = {}
    watcher = cocotb.start_soon(first_handshakes(
        env, (address, address + image.BEAT_BYTES * image.beats(2 * (2 * count + npairs))),
        (buffers.store, buffers.store + scenario.store_size(atoms)), marks))
    start = env.cycle
    cycles = await vmd_env.timed_ring(env, descs, timeout, RING_SEED)
    watcher.cancel()
    return cycles, {name: cycle - start for name, cycle in marks.items()}


async def spread_alone(env, box, label):
    """One SPREAD_CHARGES of every atom with tready high: exactly one beat per cycle, and the grid's accuracy."""
    env.grid.ready_high()
    stalls = env.grid.stalls
    await env.write_reg("CNT_CTRL", 1)
    start = env.cycle
    transfers = await vmd_env.spread_and_fence(env, [(0, box.count)])
    timing = vmd_env.spread_timing(start, transfers)
    vmd_env.check_spread_rate(env, "%s, spread alone" % label, timing)
    assert timing.beats == vmd_env.GRID_BEATS_PER_ATOM * box.count
    assert timing.cycles == timing.beats, "%s: %d beats took %d cycles with tready high" % (label, timing.beats,
                                                                                          timing.cycles)
    assert env.grid.stalls == stalls
    assert await env.reg("SPREAD_STALL") == 0, "SPREAD_STALL counted with tready high"
    vmd_env.check_grid(env, transfers, box.frac, box.charges, vmd_env.SPREAD_GRID_RESET, label)
    return timing


async def run_beside_spread(env, box, buffers, label):
    """The run behind a spread of one atom, then behind a spread of every atom; returns the cycles of both.

    The one-atom spread ends before the run issues its first pair, so the
    first batch is the run alone with the same descriptors in the ring. Both
    batches see the same memory timing, so the run must give the same
    results, counters and cycles from the doorbell to the FENCE interrupt.
    """
    address, count, npairs = buffers.lists[0]
    tail = [image.run_pairs(address, count, npairs), image.store_forces(buffers.store), image.fence(True)]
    timeout = env.step_timeout(npairs, npairs // 16, count) + vmd_env.spread_timeout(box.count)

    alone_cycles, alone_marks = await watched_ring(env, [spread_charges(0, 1)] + tail, timeout, buffers, box.count)
    alone_counters = await env.read_counters()
    alone = env.check_stores()[-1]

    env.grid.ready_high()
    mark = len(env.grid.transfers)
    start = env.cycle
    beside_cycles, beside_marks = await watched_ring(env, [spread_charges(0, box.count)] + tail, timeout, buffers,
                                                     box.count)
    beside_counters = await env.read_counters()
    beside = env.check_stores()[-1]
    timing = vmd_env.spread_timing(start, env.grid.transfers[mark:])

    env.log.info("%s: run alone %d cycles, beside the spread %d cycles from the doorbell, CNT_RUN %d and %d, "
                 "first list read at %s and %s, first store write at %s and %s", label, alone_cycles, beside_cycles,
                 alone_counters["CNT_RUN"], beside_counters["CNT_RUN"], alone_marks.get("list"),
                 beside_marks.get("list"), alone_marks.get("store"), beside_marks.get("store"))
    vmd_env.check_spread_rate(env, "%s, spread beside the run" % label, timing)
    vmd_env.same_results(alone, beside, "%s, run beside the spread" % label)
    for name in ("CNT_RUN", "CNT_ISSUE", "CNT_STALL_BANK", "CNT_GAP_MAX"):
        assert alone_counters[name] == beside_counters[name], "%s: %s %d alone, %d beside the spread" % (
            label, name, alone_counters[name], beside_counters[name])
    assert timing.beats == vmd_env.GRID_BEATS_PER_ATOM * box.count
    vmd_env.check_grid(env, env.grid.transfers[mark:], box.frac, box.charges, vmd_env.SPREAD_GRID_RESET, label)
    return alone_cycles, beside_cycles


async def step_with_spread(env, box, buffers, label):
    """The whole step with and without a SPREAD_CHARGES after LOAD_ATOMS: the spread adds at most 64 cycles.

    The spread's descriptor shifts the later ones in the ring, which changes
    the descriptor reads, so both steps run with fixed memory latencies to
    keep the random draws of the other reads out of the difference.
    """
    address, count, npairs = buffers.lists[0]
    loads = scenario.load_descriptors(buffers, box.count, box.ntypes)
    tail = [image.run_pairs(address, count, npairs), image.store_forces(buffers.store), image.fence(True)]
    timeout = env.step_timeout(npairs, npairs // 16 + 300, count) + vmd_env.spread_timeout(box.count)

    latencies = env.read_latency, env.write_latency
    env.read_latency = (FIXED_READ, FIXED_READ)
    env.write_latency = (FIXED_WRITE, FIXED_WRITE)
    plain_cycles = await vmd_env.timed_ring(env, loads + tail, timeout, RING_SEED)
    plain = env.check_stores()[-1]
    env.grid.ready_high()
    spread_cycles = await vmd_env.timed_ring(env, loads[:1] + [spread_charges(0, box.count)] + loads[1:] + tail,
                                             timeout, RING_SEED)
    with_spread = env.check_stores()[-1]
    env.read_latency, env.write_latency = latencies
    vmd_env.same_results(plain, with_spread, "%s, step with the spread" % label)
    extra = spread_cycles - plain_cycles
    env.log.info("%s: step %d cycles without the spread, %d with it, %d more (target at most %d)", label,
                 plain_cycles, spread_cycles, extra, vmd_env.STEP_EXTRA_TARGET)
    assert extra <= vmd_env.STEP_EXTRA_TARGET, "%s: the spread adds %d cycles to the step, target at most %d" % (
        label, extra, vmd_env.STEP_EXTRA_TARGET)


async def water_spread(env, atoms, seed, label, step=False):
    """Spread of the water box alone, beside its RUN_PAIRS, and with step set also inside its whole step."""
    wall = time.time()
    box, nlist, table_set = vmd_env.water_case(atoms, seed)
    buffers = await env.write_inputs(box, table_set, [nlist])
    await env.set_box(box.box_reg)
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000 + 4 * box.count)
    await env.check_reg("SPREAD_GRID")

    alone = await spread_alone(env, box, label)
    run_cycles = await run_beside_spread(env, box, buffers, label)
    if step:
        await step_with_spread(env, box, buffers, label)
    await env.check_registers()
    await env.finish()
    env.log.info("%s: %d atoms, spread alone %d cycles after a latency of %d, %.1f s", label, box.count,
                 alone.cycles, alone.latency, time.time() - wall)
    assert run_cycles[1] == run_cycles[0], "%s: the run took %d cycles alone and %d beside the spread" % (
        label, *run_cycles)


async def full_box_spread_alone(env, label):
    """The 4,096-atom box loaded and spread alone: 16,384 beats in as many cycles."""
    box = vmd_env.water_system(FULL_ATOMS, FULL_SEED)
    await vmd_env.load_atoms(env, box.frac, box.charges, box.types)
    timing = await spread_alone(env, box, label)
    await env.check_registers()
    await env.finish()
    env.log.info("%s: first beat %d cycles after the doorbell, last %d cycles after it", label, timing.latency,
                 timing.last_beat - timing.start)


@cocotb.test()
async def spread_reduced_box(dut):
    """The reduced water box spread alone and beside its RUN_PAIRS."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await water_spread(env, CI_ATOMS, CI_SEED, "reduced box spread")


@cocotb.test()
async def spread_alone_4096_atoms(dut):
    """The 4,096 atoms of the full box spread alone, with no run."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await full_box_spread_alone(env, "4,096 atoms spread alone")


@cocotb.test(skip=not FULL_BOX)
async def spread_full_box(dut):
    """The 4,096-atom water box spread alone, beside its RUN_PAIRS and inside its whole step."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await water_spread(env, FULL_ATOMS, FULL_SEED, "full box spread", step=True)
