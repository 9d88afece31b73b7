#!/usr/bin/env python3
# =============================================================================
# check.py : tb_cpr_lane outputs against the bit-true dl_cpr model
# =============================================================================
# The X line of each run carries the target and the superframe start of both
# outputs, which the comparison of tb_cpr applies per lane.
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

if __name__ == "__main__":
    folder = sys.argv[1] if len(sys.argv) > 1 else "."
    sys.exit(subprocess.call([sys.executable, str(ROOT / "dv" / "unit" / "cpr" / "check.py"), folder]))
