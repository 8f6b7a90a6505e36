# =============================================================================
# test_top_mix_faults_large.py : faults in random rings on the large build
# =============================================================================

import cocotb

from test_top_mix_faults import SHORT_CLEAN, play, shuffled

PLAN = (
    ("error", "read_list"), ("error", "run_index_j"), ("error", "write_store"), ("error", "index_row"),
    ("error", "import_record"), ("not_loaded", "slot"), ("abort", "run_groups"), ("abort_anywhere", 12),
    ("reset", "spread"),
)


@cocotb.test()
async def faults_large(dut):
    """List, store, build and import errors, a NOT_LOADED, aborts and a reset on the large build."""
    await play(dut, 7005, shuffled(PLAN, 7005), clean=SHORT_CLEAN)
