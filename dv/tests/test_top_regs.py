# =============================================================================
# test_top_regs.py : register map, reset values and access rules
# =============================================================================

from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

import vmd_env
from vmd_env import VmdEnv
from vmd_model import model, scenario

UNMAPPED = (0x064, 0x068, 0x06C, 0x070, 0x074, 0x078, 0x07C, 0x0A8, 0x0AC, 0x100, 0x800, 0xFFC)
RW_TESTED = ("RING_BASE_LO", "RING_BASE_HI", "IRQ_ENABLE", "BOX_X", "BOX_Y", "BOX_Z", "CUTOFF2", "FLOOR2",
             "CLASS_MAP")
RO_NAMES = ("ID", "BUILD", "RING_HEAD", "COMPLETED", "ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RUNS_STARTED",
            "LOADED", "ATOM_COUNT", "ENERGY_LO", "ENERGY_HI")


def build_of_module():
    return vmd_env.module_build(__name__)


async def check_reset_values(env):
    for offset, (name, access, reset, mask) in model.REGISTERS.items():
        value, resp = await env.read_reg(offset=offset)
        assert resp == AxiResp.OKAY, "%s: response %s" % (name, resp)
        if name in model.COUNTERS:
            assert value == 0, "%s reads %d after reset" % (name, value)
            continue
        expected, fixed, _ = env.model.read(offset)
        assert value & fixed == expected & fixed, "%s reads 0x%08x after reset, expected 0x%08x" % (
            name, value, expected)


async def start_clock(env, dut):
    Clock(dut.clk, vmd_env.CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def first_cycle_access_and_reset_values(dut):
    """A read in the first cycle after reset, then every reset value."""
    env = VmdEnv(dut, build_of_module(), backpressure=0)
    await start_clock(env, dut)

    async def first_read():
        return await env.axil.read(model.OFFSET["ID"], 4)

    task, handshake = await env.reset(cycles=8, first_access=first_read)
    resp = await task
    assert handshake["ar"], "the read presented in the first cycle after reset was not accepted in that cycle"
    assert int.from_bytes(resp.data, "little") == 0x564D4401
    status = await env.reg("STATUS")
    assert status & model.STATUS_SWEEP, "STATUS.SWEEP clear right after reset (0x%x)" % status
    assert not status & model.STATUS_BUSY
    await env.wait_sweep()
    await check_reset_values(env)
    await env.finish()


@cocotb.test()
async def first_cycle_write(dut):
    """A write in the first cycle after reset takes effect."""
    env = VmdEnv(dut, build_of_module(), backpressure=0)
    await start_clock(env, dut)

    async def first_write():
        return await env.axil.write(model.OFFSET["FLOOR2"], (0x1234).to_bytes(4, "little"))

    task, handshake = await env.reset(cycles=8, first_access=first_write)
    resp = await task
    env.model.write(model.OFFSET["FLOOR2"], 0x1234)
    assert resp.resp == AxiResp.OKAY
    assert handshake["aw"] and handshake["w"], "first-cycle write not accepted in that cycle: %s" % handshake
    assert await env.check_reg("FLOOR2") == 0x1234
    await env.finish()


@cocotb.test()
async def access_rules(dut):
    """RW with byte strobes, RO, W1C, W1P and unmapped addresses."""
    env = await vmd_env.make_env(dut, build_of_module())
    rng = env.rng

    # read-write registers
    for name in RW_TESTED:
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32), rng.getrandbits(32)):
            await env.write_reg(name, value)
            await env.check_reg(name)
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0xE, 0x7):
            await env.write_reg(name, rng.getrandbits(32), strobe=strobe)
            await env.check_reg(name)
    await env.write_reg("CLASS_MAP", 0x00DFB095)
    assert (await env.check_reg("CLASS_MAP")) & 0x80, "CLASS_MAP bit 7 must read as written"
    for size in (2, 8, 64, 65536, 9, 0, 0x1FFFF):
        await env.write_reg("RING_SIZE", size)
        await env.check_reg("RING_SIZE")

    # read-only registers ignore writes
    for name in RO_NAMES:
        before = await env.reg(name)
        await env.write_reg(name, ~before & 0xFFFFFFFF)
        assert await env.reg(name) == before, "%s changed on a write" % name

    # write-one-to-pulse registers read zero
    await env.write_reg("CNT_CTRL", 1)
    assert await env.reg("CNT_CTRL") == 0
    assert await env.reg("CTRL") == 0

    # an abort at idle reports through IRQ_STATUS bit 2 and irq
    await env.write_reg("IRQ_ENABLE", model.IRQ_ABORT)
    await env.abort()
    await env.wait_irq(4000)
    await env.check_reg("IRQ_STATUS")
    await env.write_reg("IRQ_STATUS", model.IRQ_FENCE | model.IRQ_ERROR)
    assert (await env.check_reg("IRQ_STATUS")) & model.IRQ_ABORT, "W1C cleared a bit written 0"
    await env.write_reg("IRQ_ENABLE", 0)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high with its enable clear"
    await env.write_reg("IRQ_ENABLE", model.IRQ_ABORT)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1, "irq low with a pending enabled bit"
    await env.clear_irq(model.IRQ_ABORT)
    assert await env.check_reg("IRQ_STATUS") == 0

    # flags are write-one-to-clear and start clear
    await env.write_reg("FLAGS", 3)
    await env.check_reg("FLAGS")

    # unmapped addresses
    for offset in UNMAPPED:
        value, resp = await env.read_reg(offset=offset)
        assert resp == AxiResp.SLVERR, "read 0x%03x answered %s" % (offset, resp)
        assert value == 0, "read 0x%03x returned 0x%x" % (offset, value)
        resp = await env.axil.write(offset, (0xFFFFFFFF).to_bytes(4, "little"))
        assert resp.resp == AxiResp.SLVERR, "write 0x%03x answered %s" % (offset, resp.resp)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def counters_clear(dut):
    """Counters read zero after CNT_CTRL and count busy cycles."""
    env = await vmd_env.make_env(dut, build_of_module())
    await env.write_reg("CNT_CTRL", 1)
    for name in model.COUNTERS:
        assert await env.reg(name) == 0, "%s not cleared" % name
    await env.submit([vmd_env.image.fence(True)])
    await env.wait_fence(4000)
    assert await env.reg("CNT_BUSY") > 0, "CNT_BUSY did not count the FENCE"
    assert await env.reg("CNT_RUN") == 0 and await env.reg("CNT_ISSUE") == 0
    await env.finish()


@cocotb.test()
async def concurrent_read_and_write(dut):
    """Reads and writes in flight together each complete."""
    env = await vmd_env.make_env(dut, build_of_module())
    writes = [cocotb.start_soon(env.write_reg("BOX_X", 0x1000 + k)) for k in range(1)]
    reads = [cocotb.start_soon(env.read_reg("ID")) for _ in range(4)]
    for task in writes:
        await task
    for task in reads:
        value, resp = await task
        assert value == 0x564D4401 and resp == AxiResp.OKAY
    await env.check_reg("BOX_X")
    await env.finish()


# -----------------------------------------------------------------------------
# Meeting points
# -----------------------------------------------------------------------------
# With fixed memory latency and no backpressure, a W1C of the fence bit
# started at a given offset from the doorbell lands within a few cycles of the
# same point of the FENCE. The sweep times each clear against the irq rise on
# the ports, so the trial that meets the set cycle is known.
FIXED_LATENCY = 60
TWO_FENCES    = [vmd_env.image.fence(False), vmd_env.image.fence(True)]
SWEEP_PASSES  = 6
SWEEP_WIDTH   = 24
CLEAR_TRIALS  = 24
RUNS_MASK     = 0x30


@dataclass
class PortEvents:
    writes: list = field(default_factory=list)
    rise: int = None
    fall: int = None


@dataclass
class Trial:
    offset: int
    outcome: str
    relative: int
    width: int
    rise: int


async def watch_ports(env, events):
    """Register write handshakes and the irq edges, one sample per cycle."""
    dut = env.dut
    addresses = []
    data = []
    level = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle = env.cycle
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            addresses.append((int(dut.s_axil_awaddr.value), cycle))
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            data.append(cycle)
        events.writes = [(address, max(at, wt)) for (address, at), wt in zip(addresses, data)]
        irq = int(dut.irq.value)
        if irq and not level and events.rise is None:
            events.rise = cycle
        if level and not irq and events.fall is None:
            events.fall = cycle
        level = irq


async def doorbell_and_write(env, offset, name, value):
    """A doorbell of FENCE and FENCE irq=1 and a raw register write offset cycles apart."""
    clk = env.dut.clk
    await RisingEdge(clk)
    if offset < 0:
        write = cocotb.start_soon(env.raw_write(name, value))
        await ClockCycles(clk, -offset)
        doorbell = cocotb.start_soon(env.submit(TWO_FENCES))
    else:
        doorbell = cocotb.start_soon(env.submit(TWO_FENCES))
        if offset:
            await ClockCycles(clk, offset)
        write = cocotb.start_soon(env.raw_write(name, value))
    await doorbell
    await write


async def wait_completed(env, timeout=4000):
    start = env.cycle
    while await env.reg("COMPLETED") != env.model.completed:
        assert env.cycle - start < timeout, "FENCE did not complete"
        await ClockCycles(env.dut.clk, 4)
    await env.wait_idle(timeout)


async def irq_trial(env, offset):
    """Outcome of a fence-bit clear, and its handshake cycle less the irq rise cycle."""
    events = PortEvents()
    monitor = cocotb.start_soon(watch_ports(env, events))
    start = env.cycle
    await doorbell_and_write(env, offset, "IRQ_STATUS", model.IRQ_FENCE)
    await wait_completed(env)
    await ClockCycles(env.dut.clk, 4)
    status = await env.reg("IRQ_STATUS")
    monitor.cancel()
    level = int(env.dut.irq.value)
    assert level == int(bool(status & model.IRQ_FENCE)), "irq %d with IRQ_STATUS 0x%x" % (level, status)
    await env.clear_irq(model.IRQ_FENCE)

    clears = [cycle for address, cycle in events.writes if address == model.OFFSET["IRQ_STATUS"]]
    assert len(clears) == 1, "clear handshakes %s" % clears
    if status & model.IRQ_FENCE:
        outcome = "kept"
    elif events.rise is not None:
        outcome = "pulsed"
    else:
        outcome = "lost"
    relative = None if events.rise is None else clears[0] - events.rise
    width = None if events.fall is None else events.fall - events.rise
    return Trial(offset, outcome, relative, width, (events.rise or start) - start)


@cocotb.test()
async def irq_status_cleared_as_set(dut):
    """A W1C of the fence bit in the cycle the FENCE sets it leaves the bit set."""
    env = await vmd_env.make_env(dut, build_of_module(), backpressure=0,
                                 read_latency=(FIXED_LATENCY, FIXED_LATENCY))
    await env.setup_ring(size=16)

    # a late clear shows when the bit is set, counted from the doorbell
    late = await irq_trial(env, 2000)
    assert late.outcome == "pulsed", "a clear long after the FENCE: %s" % late
    centre = late.rise

    trials = []
    for sweep in range(SWEEP_PASSES):
        for offset in range(centre - SWEEP_WIDTH, centre + SWEEP_WIDTH // 2):
            trial = await irq_trial(env, offset)
            trials.append(trial)
            assert trial.outcome != "lost", "fence bit lost: %s" % trial
        kept = [t.relative for t in trials if t.outcome == "kept"]
        pulsed = [t.relative for t in trials if t.outcome == "pulsed"]
        if kept and pulsed and max(kept) + 1 == min(pulsed):
            break
    assert kept and pulsed, "the sweep did not cross the set cycle: %s" % trials
    meet = max(kept)
    assert min(pulsed) == meet + 1, "no clear met the set cycle (kept up to %d, pulsed from %d)" % (
        meet, min(pulsed))

    # the pulse of a later clear lasts exactly its distance from the meeting cycle
    for trial in trials:
        if trial.outcome == "pulsed":
            assert trial.width == trial.relative - meet, "pulse width does not match the clear: %s" % trial
    hits = len([t for t in trials if t.relative == meet])
    env.log.info("%d trials, %d of them cleared in the set cycle and kept the bit", len(trials), hits)
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def counter_cleared_as_it_counts(dut):
    """CNT_CTRL written while CNT_BUSY counts every cycle: the counters restart from zero."""
    env = await vmd_env.make_env(dut, build_of_module(), backpressure=0)
    pipes = env.cfg["pipes"]
    box, nlist, table_set = vmd_env.water_case(512, 51)
    nlist = vmd_env.leading_lists(nlist, 8000)
    buffers = await env.write_inputs(box, table_set, [nlist])
    await env.set_box(box.box_reg)
    await env.submit(scenario.step_descriptors(buffers, box.count, box.ntypes))
    start = env.cycle
    while not await env.reg("CNT_ISSUE"):
        assert env.cycle - start < 40000, "the run did not start"
        await ClockCycles(dut.clk, 16)

    # CNT_BUSY counts in every cycle of the ring, so every clear meets a count
    done = 0
    for trial in range(CLEAR_TRIALS):
        if not (await env.reg("STATUS")) & RUNS_MASK:
            break
        start = env.cycle
        await env.raw_write("CNT_CTRL", 1)
        await ClockCycles(dut.clk, trial % 8)
        first_read = env.cycle
        busy = await env.reg("CNT_BUSY")
        second_read = env.cycle
        busy_again = await env.reg("CNT_BUSY")
        run = await env.reg("CNT_RUN")
        issue = await env.reg("CNT_ISSUE")
        elapsed = env.cycle - start
        if not (await env.reg("STATUS")) & RUNS_MASK:
            break
        assert busy <= first_read - start + 8, "CNT_BUSY %d only %d cycles after its clear" % (
            busy, first_read - start)
        assert busy_again - busy == second_read - first_read, "CNT_BUSY %d then %d, %d cycles apart" % (
            busy, busy_again, second_read - first_read)
        assert run <= elapsed and issue <= pipes * elapsed, "CNT_RUN %d CNT_ISSUE %d %d cycles after the clear" % (
            run, issue, elapsed)
        done += 1
    assert done >= CLEAR_TRIALS // 2, "only %d clears fell inside the run" % done
    await env.wait_fence(env.step_timeout(nlist.npairs, 1000, nlist.count))
    env.check_stores()
    await env.check_registers()
    await env.finish()
