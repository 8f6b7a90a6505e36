# =============================================================================
# test_list_builder_walk_large.py : list builder walker with 32 banks
# =============================================================================

import cocotb

from test_list_builder_walk import Grid, full_grid, lane_slots, log_walk, make_job, random_grid, started


@cocotb.test()
async def test_walks_large(dut):
    """Both reaches, open and periodic axes, and cells long enough for several 32-atom chunks."""
    bench = await started(dut, 301)
    rng = bench.rng
    assert bench.banks == 32
    for grid, max_count in ((full_grid((3, 3, 3), 1), 40), (full_grid((5, 5, 5), 2), 12),
                            (Grid((7, 6, 5), 2, (1, 0, 0), (1, 1, 1), (5, 3, 3)), 20)):
        job = make_job(rng, grid, max_count=max_count, order="index", excl=True, max_atoms=bench.max_atoms)
        cycles = await bench.run_job(job)
        log_walk(bench, "large", job, cycles)


@cocotb.test()
async def test_random_walks_large(dut):
    """Random grids, orders and traffic on 32 banks."""
    bench = await started(dut, 302)
    rng = bench.rng
    for number in range(10):
        bench.req_ready_probability = rng.choice((0.3, 1.0))
        bench.row_ready_probability = rng.choice((0.3, 1.0))
        bench.credit_probability = rng.choice((0.3, 1.0))
        grid = random_grid(rng)
        job = make_job(rng, grid, max_count=rng.choice((2, 10, 30)), order=rng.choice(("index", "random")),
                       gaps=rng.choice((0.0, 0.3)), excl=rng.random() < 0.6, max_atoms=bench.max_atoms)
        cycles = await bench.run_job(job)
        log_walk(bench, f"random {number}", job, cycles)


@cocotb.test()
async def test_lane_slots_large(dut):
    """Lane slots on cells of water density in the large build, over a home row that wraps in x."""
    bench = await started(dut, 303)
    await lane_slots(bench)
