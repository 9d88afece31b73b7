#!/usr/bin/env python3
# =============================================================================
# check.py : tb_cpr outputs against the bit-true dl_cpr model
# =============================================================================
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dl_model.config import Config  # noqa: E402
from dl_model.cpr import Cpr  # noqa: E402
from dl_model.foe import FoeOut  # noqa: E402
from dl_model.params import SYM_W, build  # noqa: E402
from dl_model.top import lanes_taking_commit  # noqa: E402
from dl_model.unitio import (pack_complex, pack_dec, pack_fields, pack_ksb, pack_phase,  # noqa: E402
                             unpack_complex, unpack_fields, unpack_ksb, unpack_sb)


# =============================================================================
# Log of the testbench: one X line per run, its S steps and O blocks
# =============================================================================
def read_runs(path):
    runs = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "X":
            runs.append({"name": fields[1], "setting": [int(v) for v in fields[2:]],
                         "steps": [], "blocks": {}})
        elif fields[0] == "S":
            runs[-1]["steps"].append([int(v, 16) for v in fields[1:]])
        elif fields[0] == "O":
            runs[-1]["blocks"][int(fields[1], 16)] = " ".join(f"{int(v, 16):x}" for v in fields[2:])
        else:
            sys.exit(f"check.py: unparsed line: {line}")
    return runs


# =============================================================================
# Model of one run, the setting changing at the committed block
# =============================================================================
def model_run(run, sizes):
    """A run with the target block and the superframe starts after its seven
    settings selects the format per lane around the target."""
    setting = run["setting"]
    if len(setting) not in (7, 12):
        sys.exit(f"check.py: {run['name']}: {len(setting)} settings")
    w_first, w_second, switch, fmt_first, fmt_second, bps_first, bps_second = setting[:7]
    first = replace(Config(), cpr_window=w_first, fmt=fmt_first, cpr_bps=bps_first)
    second = replace(Config(), cpr_window=w_second, fmt=fmt_second, cpr_bps=bps_second)
    symbols = sizes.symbols
    select = None
    if len(setting) == 12:
        target, back0, lane0, back1, lane1 = setting[7:]
        select = (target, [(back0, lane0), (back1, lane1)])
    cpr = Cpr(sizes)
    expected = {}
    for index, (sb_word, data_word, ksb_word, phase_word) in enumerate(run["steps"]):
        sb = unpack_sb(sb_word)
        data = unpack_complex(data_word, (2, symbols), SYM_W)
        mark, known = unpack_ksb(ksb_word, symbols)
        phase = unpack_fields(phase_word, (symbols,), 16)
        cfg = second if index + 1 >= switch else first
        lane_fmt = np.full((2, symbols), cfg.fmt, dtype=np.int64)
        if select is not None:
            lane_fmt[lanes_taking_commit(sb.seq, *select, symbols)] = second.fmt
        out = cpr.step(FoeOut(sb.seq, sb, data, mark, known, phase, True), cfg, lane_fmt)
        if out is not None and out.live:
            expected[out.sb.seq] = " ".join(f"{value:x}" for value in (
                pack_complex(out.r, SYM_W), pack_dec(out.dec), pack_phase(out.theta),
                pack_fields(out.jump.astype(int), 1), pack_ksb(out.ksb_mark, out.ksb_known)))
    return expected


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    runs = read_runs(folder / "cpr_log.txt")
    if not runs:
        sys.exit("check.py: no runs in cpr_log.txt")
    sizes = build("reduced")
    passed = failed = 0
    for run in runs:
        expected = model_run(run, sizes)
        run_failed = 0
        for seq, got in run["blocks"].items():
            if expected.get(seq) == got:
                passed += 1
            else:
                run_failed += 1
                if failed + run_failed <= 5:
                    print(f"{run['name']} block seq {seq:x}: rtl {got} model {expected.get(seq)}")
        if not run["blocks"]:
            run_failed += 1
            print(f"{run['name']}: no blocks logged")
        failed += run_failed
    print(f"TEST tb_cpr model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
