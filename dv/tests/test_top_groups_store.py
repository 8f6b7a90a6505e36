# =============================================================================
# test_top_groups_store.py : STORE_GROUPS order, errors, abort, reset, timing
# =============================================================================

from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

import vmd_env
from test_top_groups import (SEED, TIMED_PAIRS, group_case, last_check, load_box, new_store, run_batch, run_desc,
                             used_pairs)
from vmd_env import spread_charges
from vmd_model import halo, image, model, numeric, scenario
from vmd_model import system as water

SHORT_PAIRS  = 6000
LONG_PAIRS   = 16000
BACKPRESSURE = 0.2
ZEROS        = (0,) * numeric.GROUP_SUMS
GROUP_EXTRA  = 64

# Flag bits and fields that a STORE_GROUPS must leave zero
RESERVED_BITS = (8, 10, 11, 12, 13, 14, 15, 16, 31, 32, 128, 192, 255)


# -----------------------------------------------------------------------------
# Port monitor
# -----------------------------------------------------------------------------
class PortLog:
    """Read data beats by address and write data beats by address, with the cycle of each handshake.

    Read beats are placed by their burst's ID and position. Write data
    follows the order of the write addresses, so write beats pair with the
    addresses in order, as the memory takes them.
    """

    def __init__(self, env):
        self.env = env
        self.reads = []                  # (cycle, address)
        self.writes = []                 # (cycle, address)
        self.bursts = {}
        self.addresses = deque()
        self.beats = deque()
        self.task = cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                burst = self.bursts.setdefault(int(dut.m_axi_arid.value), deque())
                burst.append([int(dut.m_axi_araddr.value), 0])
            rid = int(dut.m_axi_rid.value) if int(dut.m_axi_rvalid.value) else None
            if rid is not None and int(dut.m_axi_rready.value) and self.bursts.get(rid):
                burst = self.bursts[rid][0]
                self.reads.append((cycle, burst[0] + image.BEAT_BYTES * burst[1]))
                burst[1] += 1
                if int(dut.m_axi_rlast.value):
                    self.bursts[rid].popleft()
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                address = int(dut.m_axi_awaddr.value)
                self.addresses.extend(address + image.BEAT_BYTES * k for k in range(int(dut.m_axi_awlen.value) + 1))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.beats.append(cycle)
            while self.addresses and self.beats:
                self.writes.append((self.beats.popleft(), self.addresses.popleft()))

    def stop(self):
        self.task.cancel()

    def writes_to(self, low, high):
        return [cycle for cycle, address in self.writes if low <= address < high]

    def reads_of(self, address, after=0):
        return [cycle for cycle, beat in self.reads if beat <= address < beat + image.BEAT_BYTES and cycle >= after]


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def loaded(env, kind="random"):
    box, nlist, table_set = group_case(kind)
    buffers = await load_box(env, box, table_set)
    return box, nlist, table_set, buffers


async def stop_and_recover(env, descs, cause, failing, label):
    """Hand over descs, check the stop against the model, abort and return to idle."""
    placed = await env.submit(descs)
    assert env.model.err_cause == cause, "%s: model gives %s" % (label, model.CAUSE_NAMES[env.model.err_cause])
    assert env.model.err_addr == env.ring.address(placed[failing]), "%s: the model stops elsewhere" % label
    await env.wait_irq(40000)
    await env.wait_status(lambda s: s & model.STATUS_STOPPED, 20000, "stop")
    env.expect(env.ram.write_if.outstanding == 0, "%s: stop reported with write responses still to come" % label)
    for name in ("ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "IRQ_STATUS", "COMPLETED", "STATUS"):
        await env.check_reg(name)
    await env.clear_irq(model.IRQ_ERROR)
    await env.abort()
    await finish_abort(env)
    env.clear_errors()
    env.log.info("%s: %s reported at ring index %d and cleared", label, model.CAUSE_NAMES[cause], placed[failing])


async def finish_abort(env):
    await env.wait_irq(20000)
    await env.wait_status(lambda s: not s & (model.STATUS_ABORT_BUSY | model.STATUS_STOPPED), 20000, "abort")
    status = await env.reg("IRQ_STATUS")
    assert status & model.IRQ_ABORT, "IRQ_STATUS 0x%x without the abort bit" % status
    await env.clear_irq(status)
    await env.check_registers()


async def wait_issued(env, fraction, npairs, timeout=200000):
    start = env.cycle
    while True:
        issued = await env.reg("CNT_ISSUE")
        if issued >= fraction * npairs:
            assert issued < npairs, "the run finished before the cut"
            return issued
        assert env.cycle - start < timeout, "the run did not progress (CNT_ISSUE %d)" % issued
        await ClockCycles(env.dut.clk, 8)


def hold_writes(env):
    """Write data channel not ready, so that a STORE_GROUPS waits with its first beat presented."""
    channel = env.ram.write_if.w_channel
    channel.clear_pause_generator()
    channel.pause = True


async def wait_write_presented(env, timeout=40000):
    start = env.cycle
    while not (env.dut.m_axi_wvalid.value.is_resolvable and int(env.dut.m_axi_wvalid.value)):
        assert env.cycle - start < timeout, "no write beat presented"
        await RisingEdge(env.dut.clk)


async def clean_step(env, box, table_set, nlist, label):
    """After an abort or reset: the sums read zero, then a short step with groups is bit-exact."""
    zeros = await env.store_groups(clear=False)
    assert zeros == ZEROS, "%s: group sums not zero before the clean step: %s" % (label, zeros)
    info = await env.step(box, table_set, [vmd_env.leading_lists(nlist, SHORT_PAIRS)], groups=True,
                          store_groups=True)
    sums, _ = env.read_groups(info.group_store)
    assert any(sums) and env.group_checks[-1][1], "%s: clean step" % label
    env.log.info("%s: clean step of %d cycles, group pairs %s", label, info.cycles, used_pairs(sums))


async def reset_with_first_access(env, label):
    """Reset with a register read in the first cycle after it, then the sweep."""
    async def first_read():
        return await env.axil.read(model.OFFSET["ID"], 4)

    task, handshake = await env.reset(cycles=12, first_access=first_read)
    resp = await task
    assert handshake["ar"], "%s: first-cycle read not accepted in that cycle" % label
    assert resp.resp == AxiResp.OKAY and int.from_bytes(resp.data, "little") == 0x564D4401
    await env.wait_sweep()
    await env.write_reg("IRQ_ENABLE", model.IRQ_FENCE | model.IRQ_ERROR | model.IRQ_ABORT)
    await env.check_registers()


# -----------------------------------------------------------------------------
# Order
# -----------------------------------------------------------------------------
@cocotb.test()
async def store_groups_clear_twice_and_before_any_run(dut):
    """STORE_GROUPS before any load, with and without clear, twice in a row, beside STORE_FORCES."""
    env = await vmd_env.make_env(dut)
    assert await env.store_groups(clear=False) == ZEROS
    assert await env.store_groups(clear=True) == ZEROS
    box, nlist, table_set, _ = await loaded(env)
    part_a, part_b = [vmd_env.leading_lists(part, SHORT_PAIRS) for part in water.split_for_runs(nlist, 2)]

    # a run, then the sums kept, read twice, cleared, and left untouched by STORE_FORCES
    kept, cleared, empty, after = await run_batch(env, [
        run_desc(env, part_a), image.store_groups(env.group_buffer(), clear=False),
        image.store_groups(env.group_buffer(), clear=True), image.store_groups(env.group_buffer(), clear=True),
        image.store_forces(new_store(env, box.count), clear=True), run_desc(env, part_b),
        image.store_forces(new_store(env, box.count), clear=False),
        image.store_groups(env.group_buffer(), clear=False)], "twice in a row")
    first_energy = env.model.stores[-2].energy
    assert kept == cleared and any(kept) and empty == ZEROS
    assert numeric.wrap(sum(kept), 64) == first_energy, "STORE_GROUPS changed the energy total"
    assert after != kept and numeric.wrap(sum(after), 64) == env.model.stores[-1].energy
    assert env.group_checks[-1][1] and env.group_checks[-4][1]

    # a STORE_FORCES with clear between run and STORE_GROUPS leaves the sums
    again, = await run_batch(env, [image.store_forces(new_store(env, box.count), clear=True),
                                   image.store_groups(env.group_buffer(), clear=True)], "after STORE_FORCES")
    assert again == after
    await env.finish()


async def poll_runs_in_flight(env, done):
    """Largest STATUS runs-in-flight field seen until done is set."""
    seen = 0
    while not done:
        status = await env.reg("STATUS")
        seen = max(seen, status >> 4 & 3)
    return seen


@cocotb.test()
async def overlapped_runs_groups_on_one(dut):
    """Two overlapped runs with groups on the first only, then on the second only."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    parts = water.split_for_runs(water.shuffle_lists(nlist, np.random.default_rng(env.seed)), 4)
    part_a, part_b = [vmd_env.leading_lists(part, SHORT_PAIRS) for part in parts[:2]]
    for flags in ((True, False), (False, True)):
        done = []
        poller = cocotb.start_soon(poll_runs_in_flight(env, done))
        sums, = await run_batch(env, [run_desc(env, part_a, groups=flags[0]), run_desc(env, part_b, groups=flags[1]),
                                      image.store_forces(new_store(env, box.count)),
                                      image.store_groups(env.group_buffer())], "groups on %s" % (flags,))
        done.append(True)
        in_flight = await poller
        result = env.model.group_stores[-1]
        runs = env.model.runs[result.run_start:result.run_end]
        assert [run.registers.groups for run in runs] == list(flags)
        assert numeric.wrap(sum(sums), 64) == runs[flags.index(True)].pair_energy
        assert not env.group_checks[-1][1], "one of two runs has groups, so no trailer bounds it"
        env.log.info("groups on %s: %d runs in flight at most, group pairs %s", flags, in_flight, used_pairs(sums))
        assert in_flight == 2, "the two runs did not overlap"
    await env.finish()


# -----------------------------------------------------------------------------
# Errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def store_groups_errors(dut):
    """A write error with and without clear, misaligned addresses and every reserved bit, each stopping the ring
    with nothing written."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    run = run_desc(env, vmd_env.leading_lists(nlist, 2000))

    # write errors on each beat
    for beat, clear, resp in ((1, True, vmd_env.RESP_SLVERR), (0, False, vmd_env.RESP_DECERR),
                              (2, True, vmd_env.RESP_DECERR)):
        address = env.group_buffer()
        env.inject_write_error(address + 64 * beat, address + 64 * beat + 64, resp)
        await stop_and_recover(env, [run, image.store_groups(address, clear), image.fence(True)],
                               model.CAUSE_AXI_WRITE, 1, "write error on beat %d, clear %d" % (beat, clear))
        assert env.model.group_stores[-1].cause == model.CAUSE_AXI_WRITE
        assert await env.store_groups(clear=False) == ZEROS

    # decode faults
    cases = [("misaligned by %d" % offset, image.store_groups(0, extra=0), offset, model.CAUSE_MISALIGNED)
             for offset in (8, 32, 1)]
    cases += [("reserved bit %d" % bit, image.store_groups(0, extra=1 << bit), 0, model.CAUSE_RESERVED)
              for bit in RESERVED_BITS]
    cases.append(("reserved bit 14 and misaligned", image.store_groups(0, extra=1 << 14), 8, model.CAUSE_RESERVED))
    for label, desc, offset, cause in cases:
        address = env.group_buffer()
        desc = image.Descriptor(desc.word | ((address + offset) << image.ADDRESS_LSB))
        await stop_and_recover(env, [image.fence(False), desc, image.fence(True)], cause, 1, label)
        assert env.ram.read(address, image.GROUP_BYTES) == bytes([vmd_env.CANARY]) * image.GROUP_BYTES, (
            "%s: the refused STORE_GROUPS wrote" % label)
    await env.finish()


# -----------------------------------------------------------------------------
# Abort and reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def abort_mid_run_with_groups(dut):
    """Abort a third of the way through a run with groups, then zero sums and a clean step."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    long = vmd_env.leading_lists(nlist, LONG_PAIRS)
    await env.write_reg("CNT_CTRL", 1)
    await env.submit([run_desc(env, long), image.store_forces(new_store(env, box.count)),
                      image.store_groups(env.group_buffer()), image.fence(True)], model_stop=0)
    issued = await wait_issued(env, 0.33, long.npairs)
    await env.abort(runs_cut=1)
    await finish_abort(env)
    env.log.info("abort after %d of %d pairs", issued, long.npairs)
    await clean_step(env, box, table_set, nlist, "abort in mid-run")
    await env.finish()


@cocotb.test()
async def abort_mid_store_groups(dut):
    """Abort while STORE_GROUPS waits on the write channel with its first beat presented, then a clean step."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    await run_batch(env, [run_desc(env, vmd_env.leading_lists(nlist, SHORT_PAIRS)),
                          image.store_forces(new_store(env, box.count))], "run before the cut")
    hold_writes(env)
    await env.submit([image.store_groups(env.group_buffer()), image.fence(True)], model_stop=0)
    await wait_write_presented(env)
    await ClockCycles(dut.clk, 20)
    await env.abort()
    await ClockCycles(dut.clk, 20)
    env.set_backpressure(BACKPRESSURE)
    await finish_abort(env)
    await clean_step(env, box, table_set, nlist, "abort in mid-STORE_GROUPS")
    await env.finish()


@cocotb.test()
async def reset_mid_run_with_groups(dut):
    """Reset while a run with groups issues, a first-cycle access, zero sums and a clean step."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    long = vmd_env.leading_lists(nlist, LONG_PAIRS)
    await env.write_reg("CNT_CTRL", 1)
    await env.submit([run_desc(env, long), image.store_forces(new_store(env, box.count)),
                      image.store_groups(env.group_buffer()), image.fence(True)], model_stop=0)
    await wait_issued(env, 0.25, long.npairs)
    await reset_with_first_access(env, "reset in mid-run")
    await clean_step(env, box, table_set, nlist, "reset in mid-run")
    await env.finish()


@cocotb.test()
async def reset_mid_store_groups(dut):
    """Reset while STORE_GROUPS waits with its first beat presented, a first-cycle access, zero sums and a clean
    step."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    await run_batch(env, [run_desc(env, vmd_env.leading_lists(nlist, SHORT_PAIRS)),
                          image.store_forces(new_store(env, box.count))], "run before the cut")
    hold_writes(env)
    await env.submit([image.store_groups(env.group_buffer()), image.fence(True)], model_stop=0)
    await wait_write_presented(env)
    await ClockCycles(dut.clk, 20)
    await reset_with_first_access(env, "reset in mid-STORE_GROUPS")
    env.set_backpressure(BACKPRESSURE)
    await clean_step(env, box, table_set, nlist, "reset in mid-STORE_GROUPS")
    await env.finish()


# -----------------------------------------------------------------------------
# Beside a spread
# -----------------------------------------------------------------------------
@cocotb.test()
async def store_groups_beside_spread(dut):
    """SPREAD_CHARGES then STORE_GROUPS, and SPREAD_CHARGES, RUN_PAIRS, STORE_GROUPS: both complete, every grid
    beat and sum checked, and the STORE_GROUPS writes while the spread still sends."""
    env = await vmd_env.make_env(dut, grid_patterns=True)
    box, nlist, table_set, _ = await loaded(env)
    short = vmd_env.leading_lists(nlist, SHORT_PAIRS)
    log = PortLog(env)
    for order in ("run first", "spread first"):
        env.grid.ready_random(0.3)
        mark = len(env.grid.transfers)
        address = env.group_buffer()
        run = run_desc(env, short)
        spread = spread_charges(0, box.count)
        descs = [run, spread] if order == "run first" else [spread, run]
        sums, = await run_batch(env, descs + [image.store_groups(address)], "STORE_GROUPS beside a spread, %s" % order)
        transfers = env.grid.transfers[mark:]
        assert len(transfers) == vmd_env.GRID_BEATS_PER_ATOM * box.count
        assert env.grid.pending() == 0
        writes = log.writes_to(address, address + image.GROUP_BYTES)
        assert len(writes) == image.GROUP_BEATS, "%d beats written to the group sums" % len(writes)
        assert writes[-1] < transfers[-1].cycle, "%s: the STORE_GROUPS waited for the spread" % order
        assert any(sums)
        vmd_env.check_grid(env, transfers, box.frac, box.charges, vmd_env.SPREAD_GRID_RESET, order)
        env.log.info("%s: last group beat at cycle %d, last grid beat at %d", order, writes[-1], transfers[-1].cycle)
    log.stop()
    env.grid.ready_high()
    await env.finish()


# -----------------------------------------------------------------------------
# Regions
# -----------------------------------------------------------------------------
@cocotb.test()
async def region_sums_add_up_to_the_whole_box(dut):
    """The solute box in two regions: the group sums of the regions' runs add up to those of the whole box."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set = group_case("solute")
    sub = vmd_env.leading_lists(water.shuffle_lists(nlist, np.random.default_rng(SEED)), 3 * TIMED_PAIRS // 2)
    class_map = env.model.regs["CLASS_MAP"]
    whole, whole_groups = halo.whole_box_results(box, sub, table_set, env.build, class_map, groups=True)
    decomposition = halo.decompose(box, sub, (2, 1, 1))
    await env.set_box(box.box_reg)
    plan = halo.write_plan(env.memory, env.alloc, decomposition, table_set, scenario.used_slots(class_map))
    for region, buffers in zip(decomposition.regions, plan.buffers):
        env.prepare_store(buffers.first_store, region.count)
        for neighbor, address in buffers.exports.items():
            env.allow_writes(address, image.export_bytes(region.ranges[neighbor][1]))
        env.ram.write(buffers.group_store, bytes([vmd_env.CANARY]) * image.GROUP_BYTES)

    totals = [0] * numeric.GROUP_SUMS
    energy = 0
    loads = plan.load_descriptors()
    for index, region in enumerate(decomposition.regions):
        sums, = await run_batch(env, loads + plan.first_pass(index, groups=True), "region %d" % index)
        loads = []
        assert last_check(env)[1]
        totals = [numeric.wrap(a + b, 64) for a, b in zip(totals, sums)]
        energy = numeric.wrap(energy + env.model.stores[-1].energy, 64)
        env.log.info("region %d: %d owned and %d halo atoms, %d pairs, group pairs %s", index, len(region.owned),
                     region.count - len(region.owned), region.nlist.npairs, used_pairs(sums))
    assert totals == list(whole_groups.sums), "region group sums %s, whole box %s" % (totals, whole_groups.sums)
    assert energy == whole.energy == numeric.wrap(sum(totals), 64)
    await env.finish()


# -----------------------------------------------------------------------------
# Read-out time
# -----------------------------------------------------------------------------
async def store_groups_cycles(env, label, clear=True, backpressure=BACKPRESSURE):
    """Cycles from the take of a STORE_GROUPS to its last write beat, with the write channel ready.

    The take is not visible at the ports. With the block idle and only the
    STORE_GROUPS and a FENCE handed over, every earlier pair has long been
    added, and the block cannot take the descriptor before the ring beat
    that holds it has arrived on the read data channel. The count therefore
    starts at the first arrival of that beat after the doorbell, which can
    only lengthen the interval measured. The write channel runs without
    backpressure, and the count ends at the handshake of the third data beat
    to the group sums.
    """
    await env.wait_idle(20000)
    env.set_backpressure(0)
    address = env.group_buffer()
    log = PortLog(env)
    doorbell = env.cycle
    placed = await env.submit([image.store_groups(address, clear), image.fence(True)])
    await env.wait_fence(20000)
    log.stop()
    env.check_stores()
    env.set_backpressure(backpressure)
    arrivals = log.reads_of(env.ring.address(placed[0]), after=doorbell)
    writes = log.writes_to(address, address + image.GROUP_BYTES)
    assert arrivals, "%s: the ring beat was not read after the doorbell" % label
    assert len(writes) == image.GROUP_BEATS, "%s: %d group beats written" % (label, len(writes))
    cycles = writes[-1] - arrivals[0]
    bound = 20 * env.cfg["pipes"] + GROUP_EXTRA
    env.log.info("%s: %d cycles from the arrival of the descriptor to the last group beat (bound %d, "
                 "20 x NUM_PIPES + 64), beats at %s", label, cycles, bound, [w - arrivals[0] for w in writes])
    assert cycles <= bound, "%s: STORE_GROUPS took %d cycles, more than %d" % (label, cycles, bound)
    return cycles


@cocotb.test()
async def store_groups_read_out_time(dut):
    """STORE_GROUPS with and without clear, after a run with groups, within 20 x NUM_PIPES + 64 cycles."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    await run_batch(env, [run_desc(env, vmd_env.leading_lists(nlist, SHORT_PAIRS))], "run")
    await store_groups_cycles(env, "STORE_GROUPS without clear", clear=False)
    await store_groups_cycles(env, "STORE_GROUPS with clear", clear=True)
    await store_groups_cycles(env, "STORE_GROUPS of cleared sums", clear=True)
    await env.finish()


@cocotb.test()
async def store_groups_write_channel_held(dut):
    """STORE_GROUPS while the memory holds its write data channel: the group beats wait on the store path and
    are written whole, with clear and without, once the channel is released."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set, _ = await loaded(env)
    await run_batch(env, [run_desc(env, vmd_env.leading_lists(nlist, SHORT_PAIRS))], "run")
    for clear in (False, True):
        await env.wait_idle(20000)
        channel = env.ram.write_if.w_channel
        channel.clear_pause_generator()
        channel.pause = True
        address = env.group_buffer()
        await env.submit([image.store_groups(address, clear), image.fence(True)])
        waited = 0
        while waited < 400 and not (int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wready.value)):
            await RisingEdge(dut.clk)
            waited += 1
        assert waited < 400, "no group beat waited on the held write channel"
        await ClockCycles(dut.clk, 40 * env.cfg["pipes"])
        assert not (await env.reg("IRQ_STATUS")) & model.IRQ_FENCE, "FENCE done with the write channel held"
        env.set_backpressure(BACKPRESSURE)
        await env.wait_fence(20000)
        env.check_stores()
        env.log.info("STORE_GROUPS %s clear: written after the write channel was held", "with" if clear else "without")
    await env.finish()
