# =============================================================================
# test_list_builder_filter_large.py : filter lanes at the large build size
# =============================================================================

import cocotb

from test_list_builder_filter import FilterBench, atom_chunks, random_box, cutoff_for, run_random


@cocotb.test()
async def test_random_builds_large(dut):
    """Random boxes, mixed pairs, masks, gaps and i switches over 32 lanes."""
    bench, kinds, sh_values = await run_random(dut, seed=0xF27, builds=18, atoms_per_build=10)
    assert bench.num_banks == 32
    assert bench.passed > 500 and bench.failed > 500, (
        f"{bench.passed} passed and {bench.failed} failed lanes"
    )
    assert bench.r2_checked == bench.checked
    dut._log.info("%d lanes checked, shifts %s", bench.checked, sorted(sh_values))


@cocotb.test()
async def test_i_switch_large(dut):
    """One-chunk i atoms back to back, each load on the chunk before its first,
    with the i record in every bank in turn."""
    bench = FilterBench(dut, seed=0xF28)
    await bench.begin()
    box6 = random_box(bench.rng, "limit")
    await bench.setup(box6, cutoff_for(bench.rng, box6, fraction=0.4))
    atoms = []
    for _ in range(64):
        pos_i = tuple(bench.rng.getrandbits(32) for _ in range(3))
        atoms.append((pos_i, [tuple(bench.rng.getrandbits(32) for _ in range(3))
                              for _ in range(bench.rng.randint(0, 31))]))
    chunks = atom_chunks(bench.rng, bench.num_banks, atoms, own_load_rate=0.0)
    banks = {chunk.load[0] for chunk in chunks if chunk.load is not None}
    await bench.run(chunks)
    await bench.drain()
    assert len(banks) >= 24, f"i records read from {len(banks)} banks"
    assert bench.checked > 500
