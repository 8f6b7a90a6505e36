# =============================================================================
# test_top_mix.py : random rings mixing every descriptor
# =============================================================================

import random

import cocotb

import vmd_env
from ring_mix import MixRing


async def mixed_ring(dut, seed, lengths):
    # SEED, 1 by default, moves every case to fresh draws
    seed += 1000 * (cocotb.RANDOM_SEED - 1)
    env = await vmd_env.make_env(dut, seed=seed, backpressure=random.Random(seed).uniform(0.1, 0.3))
    mix = MixRing(env, seed)
    await mix.start()
    for length in lengths:
        await mix.run_phase(mix.draw_phase(length))
    await mix.finish()
    return mix


@cocotb.test()
async def mix_seed_1(dut):
    """Random rings of every descriptor, seed 1."""
    await mixed_ring(dut, 1, [10, 12])
