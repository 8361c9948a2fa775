# ============================================================================
# conftest.py : Shared testbench code on the import path
# ============================================================================

import sys
from pathlib import Path

COMMON = str(Path(__file__).resolve().parent / "common")

# The simulator takes its import path from this process, so the shared
# testbench modules are visible to the cocotb tests as well.
if COMMON not in sys.path:
    sys.path.insert(0, COMMON)
