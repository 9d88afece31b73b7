#!/usr/bin/env python3
# =============================================================================
# check.py : tb_err errors against the bit-true dl_err model
# =============================================================================
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dl_model.config import Config  # noqa: E402
from dl_model.cpr import CprOut  # noqa: E402
from dl_model.err import Err  # noqa: E402
from dl_model.mon import ACQ_FOE_DA, ACQ_TRACK  # noqa: E402
from dl_model.params import DEC_W, ERR_W, SYM_W, build  # noqa: E402
from dl_model.top import lanes_taking_commit  # noqa: E402
from dl_model.unitio import (pack_complex, unpack_complex, unpack_fields, unpack_ksb,  # noqa: E402
                             unpack_sb)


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
            runs[-1]["steps"].append([int(v, 16) for v in fields[1:5]] + [int(v) for v in fields[5:8]]
                                     + [int(v, 16) for v in fields[8:]])
        elif fields[0] == "O":
            runs[-1]["blocks"][int(fields[1], 16)] = (int(fields[2]), int(fields[3], 16))
        else:
            sys.exit(f"check.py: unparsed line: {line}")
    return runs


# =============================================================================
# Model of one run, the setting changing at the committed block
# =============================================================================
def model_run(run, symbols):
    """A run with the target block and the superframe starts after its nine
    settings selects the format and CMA radius per lane around the target."""
    setting = run["setting"]
    if len(setting) not in (9, 14):
        sys.exit(f"check.py: {run['name']}: {len(setting)} settings")
    fmt_a, force_a, mode_a, radius_a, fmt_b, force_b, mode_b, radius_b, switch = setting[:9]
    first = replace(Config(), fmt=fmt_a, err_force=force_a, err_mode=mode_a, cma_radius=radius_a)
    second = replace(Config(), fmt=fmt_b, err_force=force_b, err_mode=mode_b, cma_radius=radius_b)
    select = None
    if len(setting) == 14:
        target, back0, lane0, back1, lane1 = setting[9:]
        select = (target, [(back0, lane0), (back1, lane1)])
    unit = Err(None)
    expected = {}
    zeros = np.zeros((2, symbols), dtype=np.int64)
    for index, (sb_word, r_word, dec_word, theta_word, ctl_mode, eq_run, track, ksb_word) in enumerate(
            run["steps"]):
        sb = unpack_sb(sb_word)
        r = unpack_complex(r_word, (2, symbols), SYM_W)
        dec = unpack_fields(dec_word, (2, symbols), DEC_W)
        theta = unpack_fields(theta_word, (2, symbols), 16)
        mark, known = unpack_ksb(ksb_word, symbols)
        cfg = second if index + 1 >= switch else first
        lanes = None
        if select is not None:
            take = lanes_taking_commit(sb.seq, *select, symbols)
            lanes = (np.where(take, second.fmt, cfg.fmt), np.where(take, second.cma_radius, cfg.cma_radius))
        out = unit.step(CprOut(sb, r, dec, theta, zeros.astype(bool), mark, known, True), eq_run, cfg,
                        ctl_mode, lanes, state=ACQ_TRACK if track else ACQ_FOE_DA)
        if out is not None:
            seq, valid, e = out
            expected[seq] = (int(valid), pack_complex(e, ERR_W))
    return expected


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    runs = read_runs(folder / "err_log.txt")
    if not runs:
        sys.exit("check.py: no runs in err_log.txt")
    symbols = build("reduced").symbols
    passed = failed = 0
    for run in runs:
        expected = model_run(run, symbols)
        if not run["blocks"]:
            failed += 1
            print(f"{run['name']}: no blocks logged")
        for seq, got in run["blocks"].items():
            if expected.get(seq) == got:
                passed += 1
            else:
                failed += 1
                if failed <= 5:
                    print(f"{run['name']} block seq {seq:x}: rtl {got} model {expected.get(seq)}")
    print(f"TEST tb_err model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
