# =============================================================================
# test_top_mix_faults_large.py : faults in random rings on the large build
# =============================================================================

import os

import cocotb

from test_top_mix_faults import SHORT_CLEAN, play, shuffled
from test_top_mix_fresh import first_build

# The fault ring runs only on request:
#   make test-one T=top_mix_faults_large VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"

PLAN = (
    ("error", "read_list"), ("error", "run_index_j"), ("error", "write_store"), ("error", "index_row"),
    ("error", "import_record"), ("not_loaded", "slot"), ("abort", "run_groups"), ("abort_anywhere", 12),
    ("reset", "spread"),
)


# The packer's unknown words past a list showed only while its beat buffer
# was still unwritten, so this case must be the first of its simulation.
@cocotb.test()
async def first_build_on_two_corner_cells_large(dut):
    """The first BUILD_LIST after reset on the large build, on the window of the small build's case: the list
    against the model."""
    await first_build(dut)


@cocotb.test(skip=not FULL_BOX)
async def full_box_faults_large(dut):
    """List, store, build and import errors, a NOT_LOADED, aborts and a reset on the large build."""
    await play(dut, 7005, shuffled(PLAN, 7005), clean=SHORT_CLEAN)
