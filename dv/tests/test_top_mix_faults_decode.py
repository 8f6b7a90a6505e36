# =============================================================================
# test_top_mix_faults_decode.py : decode and list faults in random rings
# =============================================================================

import cocotb

from ring_faults import ERROR_KINDS
from test_top_mix_faults import DECODE_CODES, DECODE_ROWS, play, shuffled


@cocotb.test()
async def errors_decode_and_lists(dut):
    """Decode faults of every opcode and list faults of runs and imports at random places in random rings."""
    kinds = [k for k in ERROR_KINDS if not k.startswith(("read_", "write_", "index_", "format_"))
             and k != "list_full"]
    await play(dut, 7001, [("error", kind) for kind in shuffled(kinds, 7001)], rows=DECODE_ROWS, codes=DECODE_CODES)
