"""pytest setup for the testbench."""

import sys
from pathlib import Path

# Make the tb package importable from every test folder and from the simulator
DV_DIR = Path(__file__).resolve().parent
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

