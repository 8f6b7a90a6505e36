# =============================================================================
# test_prim_ram_1rw.py : single-port RAM wrapper against a Python dictionary
# =============================================================================
# The flop build runs here and the macro build (VMD_USE_MACROS) in the module
# of the same name with the suffix _macros.

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

# Instances of tb_prim_ram_1rw: depth, width, macro, macro count, spill rows
SHAPES_1RW = [
    (512, 128, "fakeram_256x128", 2, 0),
    (2080, 64, "fakeram7_2048x39", 2, 32),
    (256, 256, "fakeram7_256x256", 1, 0),
    (64, 256, "fakeram7_64x256", 1, 0),
    (128, 64, "fakeram7_128x64", 1, 0),
    (256, 64, "fakeram_256x64", 1, 0),
    (256, 32, "fakeram7_256x32", 1, 0),
    (256, 34, "fakeram7_256x34", 1, 0),
    (300, 100, "fakeram_256x128", 2, 0),
    (16, 1024, "fakeram7_64x256", 4, 0),
    (64, 32, None, 0, 0),
    (40, 100, None, 0, 0),
    (2049, 8, "fakeram7_2048x39", 1, 1),
]
MAX_W_1RW = 1024
MAX_A_1RW = 12

MACRO_SHAPES = {
    "fakeram_256x128": (256, 128),
    "fakeram_256x64": (256, 64),
    "fakeram7_256x256": (256, 256),
    "fakeram7_64x256": (64, 256),
    "fakeram7_128x64": (128, 64),
    "fakeram7_2048x39": (2048, 39),
    "fakeram7_256x32": (256, 32),
    "fakeram7_256x34": (256, 34),
    "fakeregfile_128x64": (128, 64),
    "fakeregfile_64x64": (64, 64),
    "fakeregfile_32x46": (32, 46),
}


def bits_text(bits, index, width, slot):
    """Field of a bit string (MSB first) as text."""
    end = len(bits) - index * slot
    return bits[end - width : end]


def bits_field(bits, index, width, slot):
    """Field of a bit string; a field with unknown bits gives None."""
    text = bits_text(bits, index, width, slot)
    return int(text, 2) if set(text) <= {"0", "1"} else None


def check_mapping(dut, shapes, macros):
    """Checks the generate branch and tiles of every instance."""
    for k, (depth, width, macro, count, spill) in enumerate(shapes):
        ram = dut.g_ram[k].u_ram
        if not macros or macro is None:
            assert hasattr(ram, "g_flop"), f"instance {k} not in flops"
            continue
        tile_depth, tile_width = MACRO_SHAPES[macro]
        cols = -(-width // tile_width)
        rows = count // cols
        assert rows * cols == count
        assert depth <= rows * tile_depth + spill
        for row in range(rows):
            for col in range(cols):
                tile = ram.g_macro.g_row[row].g_col[col].g_m.u_macro
                assert tile._def_name == macro, f"instance {k}: {tile._def_name}"
        assert hasattr(ram.g_macro, "g_spill") == (spill > 0), f"instance {k}: spill"
    dut._log.info("RAM mapping checked: %s", "macros" if macros else "flops")


# Read data is defined only in the cycle after a read, and both mappings show
# every other cycle as unknown. Verilator has no unknown value, so that is
# checked on four-state simulators only.
IDLE = "idle"
FOUR_STATE = not cocotb.SIM_NAME.lower().startswith("verilator")


class RamModel:
    def __init__(self, depth, width):
        self.depth = depth
        self.width = width
        self.mem = {}
        # Word due on the read port: IDLE, None for an unwritten row, or a value
        self.read_value = IDLE
        self.reads = 0
        self.checked = 0
        self.idle_checked = 0
        self.collisions = 0


class Bench:
    def __init__(self, dut, shapes, slot, addr_slot, seed):
        self.dut = dut
        self.shapes = shapes
        self.slot = slot
        self.addr_slot = addr_slot
        self.rng = random.Random(seed)
        self.models = [RamModel(d, w) for (d, w, *_rest) in shapes]
        self.cycle = 0

    def check(self, bits):
        for k, model in enumerate(self.models):
            if model.read_value is None:
                continue
            if model.read_value == IDLE:
                if not FOUR_STATE:
                    continue
                text = bits_text(bits, k, model.width, self.slot)
                assert set(text.lower()) == {"x"}, (
                    f"cycle {self.cycle} ram {k} ({model.depth}x{model.width}): "
                    f"read data {text} after a cycle without a read"
                )
                model.idle_checked += 1
                continue
            got = bits_field(bits, k, model.width, self.slot)
            assert got == model.read_value, (
                f"cycle {self.cycle} ram {k} ({model.depth}x{model.width}): "
                f"read {got} expected {model.read_value}"
            )
            model.checked += 1

    def pick_address(self, model, hot):
        if self.rng.random() < 0.3:
            return hot[self.rng.randrange(len(hot))] % model.depth
        return self.rng.randrange(model.depth)


class Bench1rw(Bench):
    async def cycle_once(self, ops):
        """ops[k] is None, ('r', addr) or ('w', addr, data)."""
        dut = self.dut
        self.check(str(dut.rdata.value))
        en = we = addr = wdata = 0
        for k, op in enumerate(ops):
            if op is None:
                continue
            en |= 1 << k
            addr |= op[1] << (k * self.addr_slot)
            if op[0] == "w":
                we |= 1 << k
                wdata |= op[2] << (k * self.slot)
        dut.en.value = en
        dut.we.value = we
        dut.addr.value = addr
        dut.wdata.value = wdata
        await RisingEdge(dut.clk)
        for k, op in enumerate(ops):
            model = self.models[k]
            model.read_value = IDLE
            if op is None:
                continue
            if op[0] == "w":
                model.mem[op[1]] = op[2]
            else:
                model.read_value = model.mem.get(op[1])
                model.reads += 1
        self.cycle += 1
        await FallingEdge(dut.clk)

    def random_ops(self, read_rate, write_rate, hot):
        ops = []
        for model in self.models:
            draw = self.rng.random()
            address = self.pick_address(model, hot)
            if draw < write_rate:
                ops.append(("w", address, self.rng.getrandbits(model.width)))
            elif draw < write_rate + read_rate:
                ops.append(("r", address))
            else:
                ops.append(None)
        return ops


async def start_clock(dut):
    Clock(dut.clk, 2500, unit="ps").start()
    await FallingEdge(dut.clk)


async def run_1rw(dut, macros):
    """Fills every shape, then random reads, writes and idle cycles."""
    check_mapping(dut, SHAPES_1RW, macros)
    bench = Bench1rw(dut, SHAPES_1RW, MAX_W_1RW, MAX_A_1RW, seed=0x1F01)
    await start_clock(dut)
    dut.en.value = 0
    await bench.cycle_once([None] * len(bench.models))

    # Fill every row, with reads of the row just written mixed in
    longest = max(m.depth for m in bench.models)
    for step in range(longest):
        ops = []
        for model in bench.models:
            if step < model.depth:
                ops.append(("w", step, bench.rng.getrandbits(model.width)))
            else:
                ops.append(("r", bench.rng.randrange(model.depth)))
        await bench.cycle_once(ops)
        if step % 7 == 0:
            await bench.cycle_once([("r", min(step, m.depth - 1)) for m in bench.models])

    hot = [0, 1, 255, 256, 2047, 2048]
    for read_rate, write_rate in ((0.5, 0.3), (0.1, 0.6), (0.9, 0.05), (0.3, 0.3)):
        for _ in range(1500):
            await bench.cycle_once(bench.random_ops(read_rate, write_rate, hot))
    for k, model in enumerate(bench.models):
        assert model.checked > 2000, f"ram {k}: only {model.checked} checked cycles"
        assert model.idle_checked > 1000 or not FOUR_STATE, f"ram {k}: only {model.idle_checked} idle cycles"


@cocotb.test()
async def test_1rw_flops(dut):
    """Single-port shapes built in flops."""
    await run_1rw(dut, macros=False)
