# =============================================================================
# test_regs.py : register block against the register map
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from vmd_model import model

# Must match the parameters of tb_regs
NUM_PIPES = 4
NUM_BANKS = 8
MAX_ATOMS = 4096

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR
MASK32 = 0xFFFFFFFF

# -----------------------------------------------------------------------------
# Register map: offset, name, access, reset value, bits that hold a value
# -----------------------------------------------------------------------------
BUILD_VALUE = NUM_PIPES | (NUM_BANKS << 8) | ((MAX_ATOMS // 256) << 16)

REGISTERS = [
    (0x000, "ID", "RO", 0x564D4401, 0),
    (0x004, "BUILD", "RO", BUILD_VALUE, 0),
    (0x008, "CTRL", "W1P", 0, 0),
    (0x00C, "STATUS", "RO", 0, 0),
    (0x010, "RING_BASE_LO", "RW", 0, 0xFFFFFFC0),
    (0x014, "RING_BASE_HI", "RW", 0, MASK32),
    (0x018, "RING_SIZE", "RW", 0, MASK32),
    (0x01C, "RING_HEAD", "RO", 0, 0),
    (0x020, "RING_TAIL", "RW", 0, 0xFFFF),
    (0x024, "COMPLETED", "RO", 0, 0),
    (0x028, "IRQ_STATUS", "W1C", 0, 0x7),
    (0x02C, "IRQ_ENABLE", "RW", 0, 0x7),
    (0x030, "ERR_CAUSE", "RO", 0, 0),
    (0x034, "ERR_ADDR_LO", "RO", 0, 0),
    (0x038, "ERR_ADDR_HI", "RO", 0, 0),
    (0x03C, "RUNS_STARTED", "RO", 0, 0),
    (0x040, "BOX_X", "RW", 0, MASK32),
    (0x044, "BOX_Y", "RW", 0, MASK32),
    (0x048, "BOX_Z", "RW", 0, MASK32),
    (0x04C, "CUTOFF2", "RW", 0x00A3D70A, MASK32),
    (0x050, "FLOOR2", "RW", 0, MASK32),
    (0x054, "CLASS_MAP", "RW", 0x005F3015, 0x00FFFFFF),
    (0x058, "FLAGS", "W1C", 0, 0x3),
    (0x05C, "LOADED", "RO", 0, 0),
    (0x060, "ATOM_COUNT", "RO", 0, 0),
    (0x080, "CNT_CTRL", "W1P", 0, 0),
    (0x084, "CNT_BUSY", "RO", 0, 0),
    (0x088, "CNT_RUN", "RO", 0, 0),
    (0x08C, "CNT_ISSUE", "RO", 0, 0),
    (0x090, "CNT_STALL_BANK", "RO", 0, 0),
    (0x094, "CNT_STALL_EMPTY", "RO", 0, 0),
    (0x098, "CNT_STALL_CREDIT", "RO", 0, 0),
    (0x09C, "CNT_GAP_MAX", "RO", 0, 0),
    (0x0A0, "ENERGY_LO", "RO", 0, 0),
    (0x0A4, "ENERGY_HI", "RO", 0, 0),
    (0x0C0, "GRID_SIZE", "RW", 0x00010101, 0x007F7F7F),
    (0x0C4, "GRID_CTRL", "RW", 0x00000001, 0x00000703),
    (0x0C8, "HOME_LO", "RW", 0, 0x003F3F3F),
    (0x0CC, "HOME_HI", "RW", 0, 0x003F3F3F),
    (0x0D0, "LIST_CUTOFF2", "RW", 0x00A3D70A, MASK32),
    (0x0D4, "LIST_NLISTS", "RO", 0, 0),
    (0x0D8, "LIST_NPAIRS", "RO", 0, 0),
    (0x0E0, "SPREAD_GRID", "RW", 0x02008020, 0x3FFFFFFF),
    (0x0E4, "SPREAD_STALL", "RO", 0, 0),
]
OFFSET = {name: offset for offset, name, _, _, _ in REGISTERS}
MAPPED = {offset for offset, _, _, _, _ in REGISTERS}
UNMAPPED = [0x064, 0x068, 0x07C, 0x0A8, 0x0AC, 0x0BC, 0x0DC, 0x0E8, 0x0FC, 0x100, 0x7FC, 0xFFC]

IRQ_FENCE, IRQ_ERROR, IRQ_ABORT = 1, 2, 4

ENGINE_INPUTS = {
    "ring_head": 0,
    "status_busy": 0,
    "status_abort_busy": 0,
    "status_stopped": 0,
    "status_sweep": 0,
    "status_runs": 0,
    "err_set": 0,
    "err_cause": 0,
    "err_addr": 0,
    "err_clear": 0,
    "irq_fence_set": 0,
    "irq_abort_set": 0,
    "completed": 0,
    "runs_started": 0,
    "loaded": 0,
    "atom_count": 0,
    "list_nlists": 0,
    "list_npairs": 0,
    "flag_clamp_set": 0,
    "flag_sat_set": 0,
    "evt_issue": 0,
    "evt_stall_bank": 0,
    "evt_stall_empty": 0,
    "evt_stall_credit": 0,
    "evt_run_active": 0,
    "evt_gap_reset": 0,
    "evt_spread_stall": 0,
    "energy_total": 0,
}


def ring_size_effective(value):
    """Ring size as the ring uses it: even, limited to 2 to 65,536."""
    if value > 65536:
        return 65536
    return max(2, value & ~1)


def popcount(value):
    return bin(value).count("1")


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
class Testbench:
    def __init__(self, dut, master=True):
        self.dut = dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        for name, value in ENGINE_INPUTS.items():
            getattr(dut, name).value = value
        self.axil = None
        if master:
            bus = AxiLiteBus.from_prefix(dut, "s_axil")
            self.axil = AxiLiteMaster(bus, dut.clk, dut.rst_n, reset_active_level=False)
        else:
            self.idle_bus()

    def idle_bus(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        dut.s_axil_awaddr.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def read(self, offset):
        result = await self.axil.read(offset, 4)
        return int.from_bytes(result.data, "little"), result.resp

    async def write(self, offset, value, strobe=0xF):
        """Write the bytes selected by strobe, as one transfer."""
        data = value.to_bytes(4, "little")
        lanes = [lane for lane in range(4) if strobe >> lane & 1]
        if lanes == [0, 1, 2, 3]:
            result = await self.axil.write(offset, data)
            return None if result is None else result.resp
        # One transfer per contiguous run of lanes; strobes outside are low.
        resp = OKAY
        start = None
        for lane in range(5):
            inside = lane < 4 and strobe >> lane & 1
            if inside and start is None:
                start = lane
            if not inside and start is not None:
                result = await self.axil.write(offset + start, data[start:lane])
                if result is None:
                    return None
                resp = result.resp if result.resp != OKAY else resp
                start = None
        return resp

    async def read_ok(self, offset):
        value, resp = await self.read(offset)
        assert resp == OKAY, f"read of 0x{offset:03x} answered {resp}"
        return value

    async def write_ok(self, offset, value, strobe=0xF):
        resp = await self.write(offset, value, strobe)
        assert resp == OKAY, f"write of 0x{offset:03x} answered {resp}"

    async def pulse(self, name, value=1):
        """Drive an engine input for exactly one cycle."""
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0


# -----------------------------------------------------------------------------
# Cycle-exact register port, for the meeting cases
# -----------------------------------------------------------------------------
class PinDriver:
    """Drives the register port at falling edges. A value driven at a falling
    edge is sampled at the next rising edge, so it belongs to that cycle."""

    def __init__(self, dut):
        self.dut = dut

    async def write(self, offset, value, strobe=0xF, actions=None):
        """Present AW and W together at falling edge 0 and run actions[i] at
        falling edge i. Returns the response and the index of the falling edge
        where bvalid is first seen."""
        dut = self.dut
        actions = actions or {}
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = offset
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = strobe
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
        index = 0
        response = None
        aw_pending = True
        w_pending = True
        while True:
            if index in actions:
                actions[index]()
            if response is None and int(dut.s_axil_bvalid.value):
                response = (int(dut.s_axil_bresp.value), index)
            if response is not None and index >= max(actions, default=0):
                return response
            aw_now = aw_pending and int(dut.s_axil_awready.value)
            w_now = w_pending and int(dut.s_axil_wready.value)
            await FallingEdge(dut.clk)
            index += 1
            if aw_now:
                aw_pending = False
                dut.s_axil_awvalid.value = 0
            if w_now:
                w_pending = False
                dut.s_axil_wvalid.value = 0


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, and unmapped addresses SLVERR."""
    tb = Testbench(dut)
    await tb.reset()
    for offset, name, _, reset, _ in REGISTERS:
        value, resp = await tb.read(offset)
        assert resp == OKAY, f"{name} answered {resp}"
        assert value == reset, f"{name} reads 0x{value:08x}, reset value 0x{reset:08x}"
    for offset in UNMAPPED:
        value, resp = await tb.read(offset)
        assert resp == SLVERR, f"read of unmapped 0x{offset:03x} answered {resp}"
        assert value == 0, f"read of unmapped 0x{offset:03x} returned 0x{value:08x}"

    # Outputs to the engine
    assert int(dut.ring_base.value) == 0
    assert int(dut.ring_size.value) == 2
    assert int(dut.ring_tail.value) == 0
    assert int(dut.cutoff2.value) == 0x00A3D70A
    assert int(dut.class_map.value) == 0x5F3015
    assert int(dut.spread_grid.value) == 0x02008020
    assert int(dut.irq.value) == 0


@cocotb.test()
async def test_access_types(dut):
    """Random values written to every register read back by access type."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(11)
    shadow = {offset: reset for offset, _, _, reset, _ in REGISTERS}
    for _ in range(3):
        for offset, name, access, _, bits in REGISTERS:
            if name in ("CTRL", "CNT_CTRL", "IRQ_STATUS", "FLAGS"):
                continue
            value = rng.getrandbits(32)
            await tb.write_ok(offset, value)
            if access == "RW":
                shadow[offset] = value & bits
        for offset, name, _, _, _ in REGISTERS:
            value = await tb.read_ok(offset)
            assert value == shadow[offset], (
                f"{name} reads 0x{value:08x}, expected 0x{shadow[offset]:08x}"
            )

    # Outputs follow the registers
    base = shadow[OFFSET["RING_BASE_LO"]] | shadow[OFFSET["RING_BASE_HI"]] << 32
    assert int(dut.ring_base.value) == base
    assert int(dut.ring_tail.value) == shadow[OFFSET["RING_TAIL"]]
    assert int(dut.box_x.value) == shadow[OFFSET["BOX_X"]]
    assert int(dut.box_y.value) == shadow[OFFSET["BOX_Y"]]
    assert int(dut.box_z.value) == shadow[OFFSET["BOX_Z"]]
    assert int(dut.cutoff2.value) == shadow[OFFSET["CUTOFF2"]]
    assert int(dut.floor2.value) == shadow[OFFSET["FLOOR2"]]
    assert int(dut.class_map.value) == shadow[OFFSET["CLASS_MAP"]]
    assert int(dut.spread_grid.value) == shadow[OFFSET["SPREAD_GRID"]]

    # Write-1-to-pulse registers read zero
    await tb.write_ok(OFFSET["CNT_CTRL"], 1)
    assert await tb.read_ok(OFFSET["CNT_CTRL"]) == 0


@cocotb.test()
async def test_byte_strobes(dut):
    """Partial writes change only the strobed bytes."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(12)
    for offset, name, access, reset, bits in REGISTERS:
        if access != "RW":
            continue
        shadow = reset
        for _ in range(6):
            value = rng.getrandbits(32)
            strobe = rng.randrange(1, 16)
            mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            await tb.write_ok(offset, value, strobe)
            shadow = (shadow & ~mask | value & mask) & bits
            got = await tb.read_ok(offset)
            assert got == shadow, (
                f"{name} strobe {strobe:04b}: reads 0x{got:08x}, expected 0x{shadow:08x}"
            )


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped writes answer SLVERR and change nothing."""
    tb = Testbench(dut)
    await tb.reset()
    for offset in UNMAPPED:
        assert await tb.write(offset, MASK32) == SLVERR
        value, resp = await tb.read(offset)
        assert (value, resp) == (0, SLVERR)
    for offset, name, _, reset, _ in REGISTERS:
        assert await tb.read_ok(offset) == reset, f"{name} changed by an unmapped write"
    # Read-only registers accept writes and ignore them
    for offset, name, access, reset, _ in REGISTERS:
        if access == "RO":
            assert await tb.write(offset, 0x5A5A5A5A) == OKAY
            assert await tb.read_ok(offset) == reset, f"{name} changed by a write"


@cocotb.test()
async def test_ring_size(dut):
    """RING_SIZE reads as written, and the ring uses the limited even value."""
    tb = Testbench(dut)
    await tb.reset()
    for value in (0, 1, 2, 3, 5, 100, 65535, 65536, 65537, 0x12345678, MASK32):
        await tb.write_ok(OFFSET["RING_SIZE"], value)
        assert await tb.read_ok(OFFSET["RING_SIZE"]) == value
        await tb.cycles(2)
        got = int(dut.ring_size.value)
        assert got == ring_size_effective(value), f"size {value} gives {got}"


@cocotb.test()
async def test_engine_status(dut):
    """Read-only registers show the engine's levels."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(13)
    for _ in range(8):
        levels = {
            "ring_head": rng.getrandbits(16),
            "status_busy": rng.getrandbits(1),
            "status_abort_busy": rng.getrandbits(1),
            "status_stopped": rng.getrandbits(1),
            "status_sweep": rng.getrandbits(1),
            "status_runs": rng.randrange(3),
            "completed": rng.getrandbits(32),
            "runs_started": rng.getrandbits(32),
            "loaded": rng.getrandbits(23),
            "atom_count": rng.getrandbits(15),
            "energy_total": rng.getrandbits(64),
        }
        for name, value in levels.items():
            getattr(dut, name).value = value
        status = (
            levels["status_busy"]
            | levels["status_abort_busy"] << 1
            | levels["status_stopped"] << 2
            | levels["status_sweep"] << 3
            | levels["status_runs"] << 4
        )
        assert await tb.read_ok(OFFSET["STATUS"]) == status
        assert await tb.read_ok(OFFSET["RING_HEAD"]) == levels["ring_head"]
        assert await tb.read_ok(OFFSET["COMPLETED"]) == levels["completed"]
        assert await tb.read_ok(OFFSET["RUNS_STARTED"]) == levels["runs_started"]
        assert await tb.read_ok(OFFSET["LOADED"]) == levels["loaded"]
        assert await tb.read_ok(OFFSET["ATOM_COUNT"]) == levels["atom_count"]
        assert await tb.read_ok(OFFSET["ENERGY_LO"]) == levels["energy_total"] & MASK32
        assert await tb.read_ok(OFFSET["ENERGY_HI"]) == levels["energy_total"] >> 32


@cocotb.test()
async def test_interrupt(dut):
    """IRQ_STATUS bits set by the engine, cleared by W1C, irq follows enables."""
    tb = Testbench(dut)
    await tb.reset()
    sources = [("irq_fence_set", IRQ_FENCE), ("err_set", IRQ_ERROR), ("irq_abort_set", IRQ_ABORT)]
    for name, bit in sources:
        await tb.pulse(name)
        await tb.cycles(2)
        assert await tb.read_ok(OFFSET["IRQ_STATUS"]) == bit
        assert int(dut.irq.value) == 0, "irq high with no enable"
        await tb.write_ok(OFFSET["IRQ_ENABLE"], bit)
        await tb.cycles(2)
        assert int(dut.irq.value) == 1, f"irq low with {name} pending and enabled"
        await tb.write_ok(OFFSET["IRQ_ENABLE"], 0x7 & ~bit)
        await tb.cycles(2)
        assert int(dut.irq.value) == 0, "irq high with the pending bit disabled"
        await tb.write_ok(OFFSET["IRQ_ENABLE"], 0x7)
        await tb.write_ok(OFFSET["IRQ_STATUS"], 0x7 & ~bit)
        assert await tb.read_ok(OFFSET["IRQ_STATUS"]) == bit, "W1C cleared another bit"
        await tb.write_ok(OFFSET["IRQ_STATUS"], bit)
        assert await tb.read_ok(OFFSET["IRQ_STATUS"]) == 0
        await tb.cycles(2)
        assert int(dut.irq.value) == 0
        await tb.write_ok(OFFSET["IRQ_ENABLE"], 0)

    # A W1C write with its byte strobe low clears nothing
    await tb.pulse("irq_fence_set")
    await tb.write_ok(OFFSET["IRQ_STATUS"], 0x7, strobe=0xE)
    assert await tb.read_ok(OFFSET["IRQ_STATUS"]) == IRQ_FENCE


@cocotb.test()
async def test_error_capture(dut):
    """err_set captures cause and address, err_clear zeroes them."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(14)
    for _ in range(4):
        cause = rng.randrange(1, 11)
        address = rng.getrandbits(59) << 5
        dut.err_cause.value = cause
        dut.err_addr.value = address
        await tb.pulse("err_set")
        dut.err_cause.value = 0
        dut.err_addr.value = 0
        await tb.cycles(1)
        assert await tb.read_ok(OFFSET["ERR_CAUSE"]) == cause
        assert await tb.read_ok(OFFSET["ERR_ADDR_LO"]) == address & MASK32
        assert await tb.read_ok(OFFSET["ERR_ADDR_HI"]) == address >> 32
        assert await tb.read_ok(OFFSET["IRQ_STATUS"]) & IRQ_ERROR
        await tb.pulse("err_clear")
        await tb.cycles(1)
        assert await tb.read_ok(OFFSET["ERR_CAUSE"]) == 0
        assert await tb.read_ok(OFFSET["ERR_ADDR_LO"]) == 0
        assert await tb.read_ok(OFFSET["ERR_ADDR_HI"]) == 0
        await tb.write_ok(OFFSET["IRQ_STATUS"], 0x7)


@cocotb.test()
async def test_flags(dut):
    """FLAGS bits are sticky until written with 1."""
    tb = Testbench(dut)
    await tb.reset()
    await tb.pulse("flag_clamp_set")
    await tb.cycles(1)
    assert await tb.read_ok(OFFSET["FLAGS"]) == 1
    await tb.pulse("flag_sat_set")
    await tb.cycles(1)
    assert await tb.read_ok(OFFSET["FLAGS"]) == 3
    await tb.write_ok(OFFSET["FLAGS"], 1)
    assert await tb.read_ok(OFFSET["FLAGS"]) == 2
    await tb.write_ok(OFFSET["FLAGS"], 2)
    assert await tb.read_ok(OFFSET["FLAGS"]) == 0


@cocotb.test()
async def test_doorbell_and_abort(dut):
    """RING_TAIL writes pulse the doorbell, and an abort clears the tail."""
    tb = Testbench(dut, master=False)
    await tb.reset()
    pins = PinDriver(dut)
    pulses = {"ring_tail_write": 0, "abort_req": 0}

    async def count_pulses():
        while True:
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            for name in pulses:
                pulses[name] += int(getattr(dut, name).value)

    cocotb.start_soon(count_pulses())
    assert (await pins.write(OFFSET["RING_TAIL"], 0x1234))[0] == OKAY
    await tb.cycles(3)
    assert int(dut.ring_tail.value) == 0x1234
    assert pulses == {"ring_tail_write": 1, "abort_req": 0}

    # Abort clears the tail at once
    assert (await pins.write(OFFSET["CTRL"], 1))[0] == OKAY
    await tb.cycles(3)
    assert pulses == {"ring_tail_write": 1, "abort_req": 1}
    assert int(dut.ring_tail.value) == 0

    # A tail written while the abort runs is kept, and a second abort is ignored
    dut.status_abort_busy.value = 1
    assert (await pins.write(OFFSET["RING_TAIL"], 0x22))[0] == OKAY
    assert (await pins.write(OFFSET["CTRL"], 1))[0] == OKAY
    await tb.cycles(3)
    assert pulses == {"ring_tail_write": 2, "abort_req": 1}
    assert int(dut.ring_tail.value) == 0x22
    dut.status_abort_busy.value = 0

    # CTRL bits other than ABORT, and a write with byte 0 unstrobed, do nothing
    assert (await pins.write(OFFSET["CTRL"], 0xFFFFFFFE))[0] == OKAY
    assert (await pins.write(OFFSET["CTRL"], 0xFFFFFFFF, strobe=0xE))[0] == OKAY
    await tb.cycles(3)
    assert pulses == {"ring_tail_write": 2, "abort_req": 1}


@cocotb.test()
async def test_irq_set_meets_clear(dut):
    """A bit set by the engine in the cycle a W1C clears it stays set."""
    tb = Testbench(dut, master=False)
    await tb.reset()
    pins = PinDriver(dut)

    # The write takes effect in the cycle before its response shows.
    resp, latency = await pins.write(OFFSET["IRQ_STATUS"], IRQ_FENCE)
    assert resp == OKAY
    effect = latency - 1

    def drive(value):
        def action():
            dut.irq_fence_set.value = value

        return action

    for delta in (-2, -1, 0, 1):
        await tb.pulse("irq_fence_set")
        await tb.cycles(1)
        at = effect + delta
        actions = {at: drive(1), at + 1: drive(0)}
        resp, seen = await pins.write(OFFSET["IRQ_STATUS"], IRQ_FENCE, actions=actions)
        assert seen == latency, "write latency changed"
        await tb.cycles(2)
        got = int(dut.u_regs.irq_status_reg.value)
        expected = IRQ_FENCE if delta >= 0 else 0
        assert got == expected, f"set {delta} cycles from the clear: status {got}"
        await pins.write(OFFSET["IRQ_STATUS"], 0x7)
        await tb.cycles(2)


@cocotb.test()
async def test_counters(dut):
    """Counters add the events of every pipeline each cycle."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(15)
    full = (1 << NUM_PIPES) - 1
    expected = {"busy": 0, "run": 0, "issue": 0, "bank": 0, "empty": 0, "credit": 0, "spread": 0}

    await tb.write_ok(OFFSET["CNT_CTRL"], 1)
    await FallingEdge(dut.clk)
    for _ in range(300):
        events = {
            "busy": rng.getrandbits(1),
            "run": rng.getrandbits(1),
            "issue": rng.getrandbits(NUM_PIPES) if rng.random() < 0.7 else full,
            "bank": rng.getrandbits(NUM_PIPES),
            "empty": rng.getrandbits(NUM_PIPES),
            "credit": rng.getrandbits(NUM_PIPES),
            "spread": rng.getrandbits(1),
        }
        dut.status_busy.value = events["busy"]
        dut.evt_run_active.value = events["run"]
        dut.evt_issue.value = events["issue"]
        dut.evt_stall_bank.value = events["bank"]
        dut.evt_stall_empty.value = events["empty"]
        dut.evt_stall_credit.value = events["credit"]
        dut.evt_spread_stall.value = events["spread"]
        for name, value in events.items():
            expected[name] += value if name in ("busy", "run") else popcount(value)
        await FallingEdge(dut.clk)
    for name in ("status_busy", "evt_run_active", "evt_issue", "evt_stall_bank",
                 "evt_stall_empty", "evt_stall_credit", "evt_spread_stall"):
        getattr(dut, name).value = 0
    await tb.cycles(3)
    names = {
        "busy": "CNT_BUSY",
        "run": "CNT_RUN",
        "issue": "CNT_ISSUE",
        "bank": "CNT_STALL_BANK",
        "empty": "CNT_STALL_EMPTY",
        "credit": "CNT_STALL_CREDIT",
        "spread": "SPREAD_STALL",
    }
    for key, register in names.items():
        got = await tb.read_ok(OFFSET[register])
        assert got == expected[key], f"{register} reads {got}, expected {expected[key]}"

    # Clear
    await tb.write_ok(OFFSET["CNT_CTRL"], 1)
    for register in names.values():
        assert await tb.read_ok(OFFSET[register]) == 0


@cocotb.test()
async def test_counter_saturation(dut):
    """A counter stops at its maximum."""
    tb = Testbench(dut)
    await tb.reset()
    full = (1 << NUM_PIPES) - 1
    # Start near the top so that the test runs in a few cycles
    await FallingEdge(dut.clk)
    dut.u_regs.cnt_issue_reg.value = MASK32 - 10
    dut.u_regs.cnt_busy_reg.value = MASK32 - 3
    dut.u_regs.cnt_spread_reg.value = MASK32 - 4
    dut.evt_issue.value = full
    dut.status_busy.value = 1
    dut.evt_spread_stall.value = 1
    await tb.cycles(10)
    await FallingEdge(dut.clk)
    dut.evt_issue.value = 0
    dut.status_busy.value = 0
    dut.evt_spread_stall.value = 0
    await tb.cycles(3)
    assert await tb.read_ok(OFFSET["CNT_ISSUE"]) == MASK32
    assert await tb.read_ok(OFFSET["CNT_BUSY"]) == MASK32
    assert await tb.read_ok(OFFSET["SPREAD_STALL"]) == MASK32


@cocotb.test()
async def test_counter_clear_meets_count(dut):
    """A counter cleared in a cycle with an event reads zero after the clear."""
    tb = Testbench(dut, master=False)
    await tb.reset()
    pins = PinDriver(dut)
    full = (1 << NUM_PIPES) - 1
    resp, latency = await pins.write(OFFSET["CNT_CTRL"], 1)
    effect = latency - 1

    def events(value):
        def action():
            dut.evt_issue.value = full if value else 0
            dut.status_busy.value = value
            dut.evt_spread_stall.value = value

        return action

    # Events run up to and including the clear cycle, then for extra cycles.
    for extra_cycles in (0, 1, 3):
        await FallingEdge(dut.clk)
        dut.evt_issue.value = full
        dut.status_busy.value = 1
        dut.evt_spread_stall.value = 1
        await tb.cycles(5)
        actions = {effect + 1 + extra_cycles: events(0)}
        resp, seen = await pins.write(OFFSET["CNT_CTRL"], 1, actions=actions)
        assert seen == latency, "write latency changed"
        await tb.cycles(4)
        issued = int(dut.u_regs.cnt_issue_reg.value)
        busy = int(dut.u_regs.cnt_busy_reg.value)
        stalled = int(dut.u_regs.cnt_spread_reg.value)
        assert issued == popcount(full) * extra_cycles, f"CNT_ISSUE {issued} after clear"
        assert busy == extra_cycles, f"CNT_BUSY {busy} after clear"
        assert stalled == extra_cycles, f"SPREAD_STALL {stalled} after clear"


def gap_model(trace):
    """Longest run of cycles without an issue between two issues, with no gap
    reset from the first issue up to the cycle before the second."""
    longest = 0
    gap = None
    for issue, reset in trace:
        if reset:
            gap = 0 if issue else None
            continue
        if issue:
            if gap is not None:
                longest = max(longest, gap)
            gap = 0
        elif gap is not None:
            gap += 1
    return longest


@cocotb.test()
async def test_gap_max(dut):
    """CNT_GAP_MAX holds the longest issue gap, not counting across resets."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(16)
    for round_index in range(4):
        await tb.write_ok(OFFSET["CNT_CTRL"], 1)
        await FallingEdge(dut.clk)
        trace = []
        for _ in range(400):
            issue = rng.getrandbits(NUM_PIPES) if rng.random() < 0.15 else 0
            reset = 1 if rng.random() < (0.01 if round_index else 0.0) else 0
            dut.evt_issue.value = issue
            dut.evt_gap_reset.value = reset
            trace.append((issue != 0, reset))
            await FallingEdge(dut.clk)
        dut.evt_issue.value = 0
        dut.evt_gap_reset.value = 0
        await tb.cycles(3)
        got = await tb.read_ok(OFFSET["CNT_GAP_MAX"])
        assert got == gap_model(trace), f"round {round_index}: {got} != {gap_model(trace)}"

    # A long gap closed by a reset is not counted
    await tb.write_ok(OFFSET["CNT_CTRL"], 1)
    await FallingEdge(dut.clk)
    for step in ("issue", 3, "reset", 40, "issue", 5, "issue"):
        if step == "issue":
            dut.evt_issue.value = 1
            await FallingEdge(dut.clk)
            dut.evt_issue.value = 0
        elif step == "reset":
            dut.evt_gap_reset.value = 1
            await FallingEdge(dut.clk)
            dut.evt_gap_reset.value = 0
        else:
            for _ in range(step):
                await FallingEdge(dut.clk)
    await tb.cycles(3)
    assert await tb.read_ok(OFFSET["CNT_GAP_MAX"]) == 5


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """Outputs are low in reset, and transfers are taken in the first cycle."""
    tb = Testbench(dut, master=False)
    dut.rst_n.value = 0
    watched = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
               "s_axil_rvalid", "irq")
    for _ in range(4):
        await FallingEdge(dut.clk)
        for name in watched:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    # First cycle out of reset: AW, W and AR all presented
    await FallingEdge(dut.clk)
    dut.s_axil_awaddr.value = OFFSET["BOX_X"]
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0xCAFE0001
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_araddr.value = OFFSET["ID"]
    dut.s_axil_arvalid.value = 1
    assert int(dut.s_axil_awready.value) == 1, "AW not ready in the first cycle"
    assert int(dut.s_axil_wready.value) == 1, "W not ready in the first cycle"
    assert int(dut.s_axil_arready.value) == 1, "AR not ready in the first cycle"
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    got_b = got_r = False
    for _ in range(10):
        if int(dut.s_axil_rvalid.value) and not got_r:
            assert int(dut.s_axil_rdata.value) == 0x564D4401
            assert int(dut.s_axil_rresp.value) == OKAY
            got_r = True
        if int(dut.s_axil_bvalid.value) and not got_b:
            assert int(dut.s_axil_bresp.value) == OKAY
            got_b = True
        await FallingEdge(dut.clk)
    assert got_b and got_r
    assert int(dut.box_x.value) == 0xCAFE0001


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in the middle of accesses returns every register to reset."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(17)
    for _ in range(3):
        writes = []
        for _ in range(12):
            offset = rng.choice([o for o, _, a, _, _ in REGISTERS if a == "RW"])
            writes.append(cocotb.start_soon(tb.write(offset, rng.getrandbits(32))))
        await tb.pulse("irq_fence_set")
        await tb.pulse("flag_sat_set")
        dut.evt_issue.value = 1
        await tb.cycles(rng.randrange(5, 30))

        # Reset lands during the writes; outputs drop in the same cycle
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                     "s_axil_rvalid", "irq"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        dut.evt_issue.value = 0
        await tb.cycles(3)
        for task in writes:
            task.cancel()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        for offset, name, _, reset, _ in REGISTERS:
            value = await tb.read_ok(offset)
            assert value == reset, f"{name} reads 0x{value:08x} after reset"


# -----------------------------------------------------------------------------
# Off-diagonal box registers
# -----------------------------------------------------------------------------
TILT_REGISTERS = ("BOX_BX", "BOX_CX", "BOX_CY")
TILT_OUTPUTS = {"BOX_BX": "box_bx", "BOX_CX": "box_cx", "BOX_CY": "box_cy"}
BOX_OUTPUTS = {"BOX_X": "box_x", "BOX_Y": "box_y", "BOX_Z": "box_z", "CUTOFF2": "cutoff2",
               "FLOOR2": "floor2", "CLASS_MAP": "class_map", **TILT_OUTPUTS}
WRITABLE_NEIGHBOURS = ("BOX_X", "BOX_Y", "BOX_Z", "CUTOFF2", "FLOOR2", "CLASS_MAP")
TILT_NEIGHBOURS = WRITABLE_NEIGHBOURS + ("ENERGY_LO", "ENERGY_HI")
TILT_GAPS = (0x0A8, 0x0AC, 0x0BC)


def tilt_values(rng):
    """Edge values, walking ones and zeros, and random values."""
    values = [0, MASK32, 0x80000000, 0x7FFFFFFF, 0x55555555, 0xAAAAAAAA, 1, 0xFFFFFFFE]
    values += [1 << bit for bit in range(32)] + [MASK32 ^ (1 << bit) for bit in range(32)]
    return values + [rng.getrandbits(32) for _ in range(16)]


def check_box_outputs(dut, reference):
    for name, port in BOX_OUTPUTS.items():
        got = int(getattr(dut, port).value)
        want = reference.regs[name]
        assert got == want, f"{port} is 0x{got:08x}, {name} holds 0x{want:08x}"


async def check_tilt_reads(tb, reference):
    for name in TILT_REGISTERS + TILT_NEIGHBOURS:
        offset = model.OFFSET[name]
        want, mask, _ = reference.read(offset)
        got = await tb.read_ok(offset)
        assert got & mask == want, f"{name} reads 0x{got:08x}, expected 0x{want:08x}"
    for offset in TILT_GAPS:
        assert await tb.read(offset) == (0, SLVERR), f"0x{offset:03x} is not unmapped"


class PinReader:
    """Single reads on the register port, driven at falling edges."""

    def __init__(self, dut):
        self.dut = dut

    async def read(self, offset):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_araddr.value = offset
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        pending = True
        for _ in range(20):
            if int(dut.s_axil_rvalid.value):
                value = int(dut.s_axil_rdata.value)
                resp = int(dut.s_axil_rresp.value)
                await FallingEdge(dut.clk)
                dut.s_axil_arvalid.value = 0
                return value, resp
            accepted = pending and int(dut.s_axil_arready.value)
            await FallingEdge(dut.clk)
            if accepted:
                pending = False
                dut.s_axil_arvalid.value = 0
        raise AssertionError(f"no read data for 0x{offset:03x}")


async def reset_during_writes(tb, dut, names):
    """Writes all ones to the named registers and resets while they are in flight."""
    writes = [cocotb.start_soon(tb.write(model.OFFSET[name], MASK32)) for name in names]
    await tb.cycles(3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await tb.cycles(3)
    for task in writes:
        task.cancel()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


@cocotb.test()
async def test_tilt_reset(dut):
    """BOX_BX, BOX_CX and BOX_CY reset to zero, also after being written,
    and the addresses around them stay unmapped."""
    tb = Testbench(dut)
    reference = model.VmdModel(memory=None)
    await tb.reset()
    check_box_outputs(dut, reference)
    await check_tilt_reads(tb, reference)

    # Written, then reset with a write in flight
    rng = random.Random(20)
    for name in TILT_REGISTERS:
        await tb.write_ok(model.OFFSET[name], rng.getrandbits(32) | 0x8000_0001)
    await reset_during_writes(tb, dut, TILT_REGISTERS)
    check_box_outputs(dut, reference)
    await check_tilt_reads(tb, reference)


@cocotb.test()
async def test_tilt_access(dut):
    """Full 32-bit values in each off-diagonal register read back and reach
    its output, and the registers around them are unaffected both ways."""
    tb = Testbench(dut)
    reference = model.VmdModel(memory=None)
    await tb.reset()
    rng = random.Random(21)
    for name in WRITABLE_NEIGHBOURS:
        value = rng.getrandbits(32)
        await tb.write_ok(model.OFFSET[name], value)
        reference.write(model.OFFSET[name], value)

    for name in TILT_REGISTERS:
        offset = model.OFFSET[name]
        for count, value in enumerate(tilt_values(rng)):
            await tb.write_ok(offset, value)
            reference.write(offset, value)
            check_box_outputs(dut, reference)
            assert await tb.read_ok(offset) == value, f"{name} lost 0x{value:08x}"
            if count % 8 == 0:
                await check_tilt_reads(tb, reference)

    # Writes to the neighbours and the gaps leave the off-diagonals alone
    for _ in range(4):
        for name in WRITABLE_NEIGHBOURS:
            value = rng.getrandbits(32)
            await tb.write_ok(model.OFFSET[name], value)
            reference.write(model.OFFSET[name], value)
        for offset in TILT_GAPS:
            assert await tb.write(offset, rng.getrandbits(32)) == SLVERR
        check_box_outputs(dut, reference)
        await check_tilt_reads(tb, reference)


@cocotb.test()
async def test_tilt_byte_strobes(dut):
    """Every strobe pattern on each off-diagonal register, as one transfer,
    changes exactly the strobed bytes."""
    tb = Testbench(dut, master=False)
    await tb.reset()
    pins = PinDriver(dut)
    reader = PinReader(dut)
    reference = model.VmdModel(memory=None)
    rng = random.Random(22)
    for name in TILT_REGISTERS:
        offset = model.OFFSET[name]
        for _ in range(2):
            patterns = list(range(16))
            rng.shuffle(patterns)
            for strobe in patterns:
                value = rng.getrandbits(32)
                resp, _ = await pins.write(offset, value, strobe)
                assert resp == OKAY, f"{name} strobe {strobe:04b} answered {resp}"
                reference.write(offset, value, strobe)
                await tb.cycles(1)
                check_box_outputs(dut, reference)
                got, resp = await reader.read(offset)
                want = reference.regs[name]
                assert resp == OKAY
                assert got == want, (
                    f"{name} strobe {strobe:04b}: reads 0x{got:08x}, expected 0x{want:08x}")


# -----------------------------------------------------------------------------
# List build registers
# -----------------------------------------------------------------------------
LIST_REGISTERS = ("GRID_SIZE", "GRID_CTRL", "HOME_LO", "HOME_HI", "LIST_CUTOFF2")
LIST_OUTPUTS = {"GRID_SIZE": "grid_size", "GRID_CTRL": "grid_ctrl", "HOME_LO": "home_lo",
                "HOME_HI": "home_hi", "LIST_CUTOFF2": "list_cutoff2"}
LIST_GAPS = (0x0BC, 0x0DC)


def check_list_outputs(dut, reference):
    for name, port in LIST_OUTPUTS.items():
        got = int(getattr(dut, port).value)
        want = reference.regs[name]
        assert got == want, f"{port} is 0x{got:08x}, {name} holds 0x{want:08x}"


async def check_list_reads(tb, reference):
    for name in LIST_REGISTERS + ("LIST_NLISTS", "LIST_NPAIRS", "BOX_CY"):
        offset = model.OFFSET[name]
        want, mask, _ = reference.read(offset)
        got = await tb.read_ok(offset)
        assert got & mask == want, f"{name} reads 0x{got:08x}, expected 0x{want:08x}"
    for offset in LIST_GAPS:
        assert await tb.read(offset) == (0, SLVERR), f"0x{offset:03x} is not unmapped"


@cocotb.test()
async def test_list_reset(dut):
    """The grid registers and LIST_CUTOFF2 reset to their values, also after
    being written, with a write in flight at the reset."""
    tb = Testbench(dut)
    reference = model.VmdModel(memory=None)
    await tb.reset()
    check_list_outputs(dut, reference)
    await check_list_reads(tb, reference)
    assert reference.regs["GRID_SIZE"] == 0x00010101 and reference.regs["GRID_CTRL"] == 1
    assert reference.regs["LIST_CUTOFF2"] == 0x00A3D70A

    rng = random.Random(30)
    for name in LIST_REGISTERS:
        await tb.write_ok(model.OFFSET[name], rng.getrandbits(32) | 0x0101_0101)
    await reset_during_writes(tb, dut, LIST_REGISTERS)
    check_list_outputs(dut, reference)
    await check_list_reads(tb, reference)


@cocotb.test()
async def test_list_access(dut):
    """Values written to the grid registers read back with their reserved bits
    zero and reach the outputs, and the counts and LOADED bit 2 read what the
    engine gives."""
    tb = Testbench(dut)
    reference = model.VmdModel(memory=None)
    await tb.reset()
    rng = random.Random(31)
    for name in LIST_REGISTERS:
        offset = model.OFFSET[name]
        for count, value in enumerate(tilt_values(rng)):
            await tb.write_ok(offset, value)
            reference.write(offset, value)
            check_list_outputs(dut, reference)
            want, _, _ = reference.read(offset)
            assert await tb.read_ok(offset) == want, f"{name} after 0x{value:08x}"
            if count % 16 == 0:
                await check_list_reads(tb, reference)

    # Writes to the gaps and the read-only counts change nothing
    for offset in LIST_GAPS:
        assert await tb.write(offset, MASK32) == SLVERR
    for name in ("LIST_NLISTS", "LIST_NPAIRS"):
        assert await tb.write(model.OFFSET[name], MASK32) == OKAY
    check_list_outputs(dut, reference)
    await check_list_reads(tb, reference)

    # Counts and the list-built bit come from the engine
    for nlists, npairs in ((1, 2), (0xFFFFFFFF, 0x8000_0001), (12345, 678901), (0, 0)):
        dut.list_nlists.value = nlists
        dut.list_npairs.value = npairs
        await tb.cycles(1)
        assert await tb.read_ok(model.OFFSET["LIST_NLISTS"]) == nlists
        assert await tb.read_ok(model.OFFSET["LIST_NPAIRS"]) == npairs
    for loaded in (0x4, 0x7, 0x0C2707, 0x3):
        dut.loaded.value = loaded
        await tb.cycles(1)
        assert await tb.read_ok(model.OFFSET["LOADED"]) == loaded
    dut.loaded.value = 0


@cocotb.test()
async def test_list_byte_strobes(dut):
    """Every strobe pattern on each grid register, as one transfer, changes
    exactly the strobed bytes of its writable fields."""
    tb = Testbench(dut, master=False)
    await tb.reset()
    pins = PinDriver(dut)
    reader = PinReader(dut)
    reference = model.VmdModel(memory=None)
    rng = random.Random(32)
    for name in LIST_REGISTERS:
        offset = model.OFFSET[name]
        patterns = list(range(16))
        rng.shuffle(patterns)
        for strobe in patterns:
            value = rng.getrandbits(32)
            resp, _ = await pins.write(offset, value, strobe)
            assert resp == OKAY, f"{name} strobe {strobe:04b} answered {resp}"
            reference.write(offset, value, strobe)
            await tb.cycles(1)
            check_list_outputs(dut, reference)
            got, resp = await reader.read(offset)
            want = reference.regs[name]
            assert resp == OKAY
            assert got == want, f"{name} strobe {strobe:04b}: reads 0x{got:08x}, expected 0x{want:08x}"


# -----------------------------------------------------------------------------
# Charge-spreading registers
# -----------------------------------------------------------------------------
SPREAD_GRID_RESET = 0x02008020
SPREAD_GRID_BITS = 0x3FFFFFFF
SPREAD_FIELD_LSBS = (0, 10, 20)
SPREAD_NEIGHBOURS = ("LIST_CUTOFF2", "LIST_NLISTS", "LIST_NPAIRS", "SPREAD_STALL")
SPREAD_GAPS = (0x0DC, 0x0E8, 0x0EC)


def spread_grid_values(rng):
    """Field limits on each axis, reserved bits set, walking ones and random values."""
    values = [0, MASK32, SPREAD_GRID_BITS, 0xC0000000, SPREAD_GRID_RESET]
    for lsb in SPREAD_FIELD_LSBS:
        for field in (0, 1, 7, 8, 9, 31, 32, 511, 512, 513, 1023):
            values.append(SPREAD_GRID_RESET & ~(0x3FF << lsb) | field << lsb)
            values.append(0xC0000000 | field << lsb)
    values += [1 << bit for bit in range(32)]
    return values + [rng.getrandbits(32) for _ in range(16)]


async def check_spread_reads(tb, grid, stall=0):
    got = await tb.read_ok(OFFSET["SPREAD_GRID"])
    assert got == grid, f"SPREAD_GRID reads 0x{got:08x}, expected 0x{grid:08x}"
    got = await tb.read_ok(OFFSET["SPREAD_STALL"])
    assert got == stall, f"SPREAD_STALL reads {got}, expected {stall}"
    for offset in SPREAD_GAPS:
        assert await tb.read(offset) == (0, SLVERR), f"0x{offset:03x} is not unmapped"


@cocotb.test()
async def test_spread_reset(dut):
    """SPREAD_GRID resets to 32 points per axis and SPREAD_STALL to zero, also
    with writes in flight and stall events running into the reset."""
    tb = Testbench(dut)
    await tb.reset()
    assert int(dut.spread_grid.value) == SPREAD_GRID_RESET
    await check_spread_reads(tb, SPREAD_GRID_RESET)

    await tb.write_ok(OFFSET["SPREAD_GRID"], 0x3FF7FDFF)
    await FallingEdge(dut.clk)
    dut.evt_spread_stall.value = 1
    await tb.cycles(20)
    assert await tb.read_ok(OFFSET["SPREAD_STALL"]) > 0
    writes = [cocotb.start_soon(tb.write(OFFSET[name], MASK32))
              for name in ("SPREAD_GRID", "LIST_CUTOFF2")]
    await tb.cycles(3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await tb.cycles(3)
    for task in writes:
        task.cancel()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.evt_spread_stall.value = 0
    await RisingEdge(dut.clk)
    assert int(dut.spread_grid.value) == SPREAD_GRID_RESET
    await check_spread_reads(tb, SPREAD_GRID_RESET)


@cocotb.test()
async def test_spread_grid_access(dut):
    """Every value written to SPREAD_GRID reads back and reaches the engine with
    bits 31:30 zero, out-of-range fields included, and the registers around it
    are unaffected both ways."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(40)
    neighbours = {name: reset for _, name, _, reset, _ in REGISTERS if name in SPREAD_NEIGHBOURS}
    cutoff = rng.getrandbits(32)
    await tb.write_ok(OFFSET["LIST_CUTOFF2"], cutoff)
    neighbours["LIST_CUTOFF2"] = cutoff

    grid = SPREAD_GRID_RESET
    for count, value in enumerate(spread_grid_values(rng)):
        await tb.write_ok(OFFSET["SPREAD_GRID"], value)
        grid = value & SPREAD_GRID_BITS
        assert int(dut.spread_grid.value) == grid, f"spread_grid after 0x{value:08x}"
        assert await tb.read_ok(OFFSET["SPREAD_GRID"]) == grid, f"SPREAD_GRID after 0x{value:08x}"
        if count % 16 == 0:
            for name, want in neighbours.items():
                assert await tb.read_ok(OFFSET[name]) == want, f"{name} changed"

    # The counter, the neighbours and the gaps leave SPREAD_GRID alone
    assert await tb.write(OFFSET["SPREAD_STALL"], MASK32) == OKAY
    for offset in SPREAD_GAPS:
        assert await tb.write(offset, rng.getrandbits(32)) == SLVERR
    cutoff = rng.getrandbits(32)
    await tb.write_ok(OFFSET["LIST_CUTOFF2"], cutoff)
    assert int(dut.spread_grid.value) == grid
    await check_spread_reads(tb, grid)
    assert await tb.read_ok(OFFSET["LIST_CUTOFF2"]) == cutoff


@cocotb.test()
async def test_spread_grid_byte_strobes(dut):
    """Every strobe pattern on SPREAD_GRID, as one transfer, changes exactly
    the strobed bytes of bits 29:0."""
    tb = Testbench(dut, master=False)
    await tb.reset()
    pins = PinDriver(dut)
    reader = PinReader(dut)
    rng = random.Random(41)
    grid = SPREAD_GRID_RESET
    for _ in range(2):
        patterns = list(range(16))
        rng.shuffle(patterns)
        for strobe in patterns:
            value = rng.getrandbits(32) | 0xC0000000
            resp, _ = await pins.write(OFFSET["SPREAD_GRID"], value, strobe)
            assert resp == OKAY, f"SPREAD_GRID strobe {strobe:04b} answered {resp}"
            mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            grid = (grid & ~mask | value & mask) & SPREAD_GRID_BITS
            await tb.cycles(1)
            assert int(dut.spread_grid.value) == grid, f"spread_grid after strobe {strobe:04b}"
            got, resp = await reader.read(OFFSET["SPREAD_GRID"])
            assert resp == OKAY
            assert got == grid, f"strobe {strobe:04b}: reads 0x{got:08x}, expected 0x{grid:08x}"


@cocotb.test()
async def test_spread_stall_count(dut):
    """SPREAD_STALL counts exactly the cycles with the stall event high, in
    bursts and long runs, and CNT_CTRL bit 0 clears it."""
    tb = Testbench(dut)
    await tb.reset()
    rng = random.Random(42)
    await tb.write_ok(OFFSET["CNT_CTRL"], 1)
    expected = 0
    for round_index in range(4):
        await FallingEdge(dut.clk)
        for _ in range(rng.randrange(50, 400)):
            stall = rng.random() < (0.9 if round_index == 2 else 0.3)
            dut.evt_spread_stall.value = int(stall)
            dut.evt_stall_bank.value = rng.getrandbits(NUM_PIPES)
            dut.status_busy.value = rng.getrandbits(1)
            expected += int(stall)
            await FallingEdge(dut.clk)
        dut.evt_spread_stall.value = 0
        dut.evt_stall_bank.value = 0
        dut.status_busy.value = 0
        await tb.cycles(3)
        got = await tb.read_ok(OFFSET["SPREAD_STALL"])
        assert got == expected, f"round {round_index}: SPREAD_STALL {got}, expected {expected}"

    # A write of CNT_CTRL without bit 0 or with byte 0 unstrobed keeps the count
    await tb.write_ok(OFFSET["CNT_CTRL"], 0xFFFFFFFE)
    await tb.write_ok(OFFSET["CNT_CTRL"], MASK32, strobe=0xE)
    assert await tb.read_ok(OFFSET["SPREAD_STALL"]) == expected
    await tb.write_ok(OFFSET["CNT_CTRL"], 1)
    assert await tb.read_ok(OFFSET["SPREAD_STALL"]) == 0
