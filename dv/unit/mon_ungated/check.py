#!/usr/bin/env python3
# =============================================================================
# check.py : bit-true check of the ungated mon testbench
# =============================================================================
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "mon"))

from check import main  # noqa: E402

if __name__ == "__main__":
    main()
