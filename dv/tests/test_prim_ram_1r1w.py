# =============================================================================
# test_prim_ram_1r1w.py : one-read one-write RAM wrapper against a dictionary
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from test_prim_ram_1rw import FOUR_STATE, IDLE, Bench, check_mapping, start_clock

# Instances of tb_prim_ram_1r1w
SHAPES_1R1W = [
    (512, 147, "fakeregfile_128x64", 12, 0),
    (256, 512, "fakeregfile_128x64", 16, 0),
    (64, 128, "fakeregfile_64x64", 2, 0),
    (32, 138, "fakeregfile_32x46", 3, 0),
    (130, 64, "fakeregfile_128x64", 1, 2),
    (40, 64, None, 0, 0),
    (16, 200, None, 0, 0),
    (100, 147, "fakeregfile_128x64", 3, 0),
]
MAX_W_1R1W = 512
MAX_A_1R1W = 9


class Bench1r1w(Bench):
    async def cycle_once(self, reads, writes):
        """reads[k] is None or an address; writes[k] is None or (addr, data)."""
        dut = self.dut
        self.check(str(dut.rd_data.value))
        rd_en = rd_addr = wr_en = wr_addr = wr_data = 0
        for k in range(len(self.models)):
            if reads[k] is not None:
                rd_en |= 1 << k
                rd_addr |= reads[k] << (k * self.addr_slot)
            if writes[k] is not None:
                wr_en |= 1 << k
                wr_addr |= writes[k][0] << (k * self.addr_slot)
                wr_data |= writes[k][1] << (k * self.slot)
        dut.rd_en.value = rd_en
        dut.rd_addr.value = rd_addr
        dut.wr_en.value = wr_en
        dut.wr_addr.value = wr_addr
        dut.wr_data.value = wr_data
        await RisingEdge(dut.clk)
        for k, model in enumerate(self.models):
            # The read sees the array before this cycle's write.
            model.read_value = IDLE
            if reads[k] is not None:
                model.read_value = model.mem.get(reads[k])
                model.reads += 1
                if writes[k] is not None and writes[k][0] == reads[k]:
                    model.collisions += 1
            if writes[k] is not None:
                model.mem[writes[k][0]] = writes[k][1]
        self.cycle += 1
        await FallingEdge(dut.clk)

    def random_ops(self, read_rate, write_rate, collide_rate, hot):
        reads = []
        writes = []
        for model in self.models:
            read = self.pick_address(model, hot) if self.rng.random() < read_rate else None
            write = None
            if self.rng.random() < write_rate:
                if read is not None and self.rng.random() < collide_rate:
                    address = read
                else:
                    address = self.pick_address(model, hot)
                write = (address, self.rng.getrandbits(model.width))
            reads.append(read)
            writes.append(write)
        return reads, writes


async def run_1r1w(dut, macros):
    """Random traffic in which a same-address read and write return the old word."""
    check_mapping(dut, SHAPES_1R1W, macros)
    bench = Bench1r1w(dut, SHAPES_1R1W, MAX_W_1R1W, MAX_A_1R1W, seed=0x1F02)
    await start_clock(dut)
    idle = [None] * len(bench.models)
    await bench.cycle_once(idle, idle)

    # Fill every row while reading the row being written
    longest = max(m.depth for m in bench.models)
    for step in range(longest):
        reads = []
        writes = []
        for model in bench.models:
            row = step % model.depth
            reads.append(row)
            writes.append((row, bench.rng.getrandbits(model.width)) if step < model.depth else None)
        await bench.cycle_once(reads, writes)

    hot = [0, 1, 31, 32, 127, 128, 129]
    for read_rate, write_rate, collide in ((0.6, 0.6, 0.3), (0.2, 0.9, 0.5), (0.9, 0.2, 0.5)):
        for _ in range(2000):
            await bench.cycle_once(*bench.random_ops(read_rate, write_rate, collide, hot))
    for k, model in enumerate(bench.models):
        assert model.collisions > 50, f"ram {k}: only {model.collisions} collisions"
        assert model.checked > 2000, f"ram {k}: only {model.checked} checked cycles"
        assert model.idle_checked > 1000 or not FOUR_STATE, f"ram {k}: only {model.idle_checked} idle cycles"


@cocotb.test()
async def test_1r1w_flops(dut):
    """1R1W shapes built in flops."""
    await run_1r1w(dut, macros=False)
