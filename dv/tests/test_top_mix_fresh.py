# =============================================================================
# test_top_mix_fresh.py : mixed ring cases that need a fresh simulation
# =============================================================================

import cocotb

import vmd_env
from test_top_mix import fixed_phase, loaded_mix
from vmd_env import Grid
from vmd_model import image

BUILD_CUTOFF2 = 3426240


async def first_build(dut):
    mix = await loaded_mix(dut)
    window = Grid((5, 5, 5), 2, (True, True, True), (4, 3, 4), (4, 4, 4))
    items = mix.draw_build(window, vmd_env.cutoff_nm(BUILD_CUTOFF2)) + [mix.item(image.fence(True), "fence")]
    await mix.run_phase(fixed_phase("first build", items))
    await mix.finish()


# The packer's unknown words past a list showed only while its beat buffer
# was still unwritten, so this case must be the first of its simulation.
@cocotb.test()
async def first_build_on_two_corner_cells(dut):
    """The first BUILD_LIST after reset, on the home window of cells (4, 3, 4) and (4, 4, 4) of a 5 x 5 x 5 grid
    with R = 2: the list against the model."""
    await first_build(dut)
