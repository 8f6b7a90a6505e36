# =============================================================================
# test_top_mix_large.py : mixed random rings on the large build
# =============================================================================

import cocotb

from test_top_mix import LARGE_ROWS, mixed_ring


@cocotb.test()
async def mix_large_seed_1(dut):
    """Random rings of every descriptor on the large build."""
    mix = await mixed_ring(dut, 501, (14, 14, 14))
    missing = sorted(LARGE_ROWS - set(mix.cover.reached()))
    assert not missing, "meeting points not reached by seed 501: %s" % ", ".join(missing)
