#!/usr/bin/env python3
# =============================================================================
# check.py : tb_foe_full log against the bit-true dl_foe model
# =============================================================================
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import foe_check  # noqa: E402

if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: check.py <build dir of unit_foe_full>")
    sys.exit(foe_check.main([str(Path(sys.argv[1]) / "foe_log.txt"), "--build", "full"]))
