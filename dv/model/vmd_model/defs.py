# =============================================================================
# defs.py : shared widths and latencies of the RTL include
# =============================================================================

import pathlib
import re
from functools import lru_cache

INCLUDE = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "vmd_defs.vh"


@lru_cache(maxsize=None)
def read_defs():
    """Every decimal localparam of the include, by name."""
    return {name: int(value)
            for name, value in re.findall(r"localparam\s+(\w+)\s*=\s*(\d+)\s*;", INCLUDE.read_text())}
