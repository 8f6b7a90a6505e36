# =============================================================================
# test_top_mix_faults_aborts.py : aborts and resets in random rings
# =============================================================================

import cocotb

from test_top_mix_faults import ABORT_ROWS, ABORT_TARGETS, play, shuffled


@cocotb.test()
async def aborts_and_resets(dut):
    """Aborts in the middle of every long descriptor and at random cycles, and resets in mid-traffic."""
    plan = [("abort", target) for target in ABORT_TARGETS] + [("abort_anywhere", 12), ("abort_anywhere", 20)]
    plan += [("reset", target) for target in ("run_groups", "build", "spread", "export")]
    await play(dut, 7003, shuffled(plan, 7003), rows=ABORT_ROWS)
