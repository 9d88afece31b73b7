#!/usr/bin/env python3
# =============================================================================
# foe_check.py : dl_foe testbench log against the bit-true dl_foe model
# =============================================================================

import argparse
import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.config import Config  # noqa: E402
from dl_model.foe import Foe  # noqa: E402
from dl_model.params import POS_W, SYM_W, build  # noqa: E402
from dl_model.unitio import (pack_complex, pack_ksb, pack_phase, unpack_complex,  # noqa: E402
                             unpack_sb)

SETTINGS = ("fmt", "foe_kp_shift", "foe_ki_shift", "foe_freeze", "pilot_period", "pilot_groups")


# =============================================================================
# Log: X per run, S per step in, O per step out
# =============================================================================
def read_runs(path):
    runs = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "X":
                values = [int(v, 16) for v in fields[2:]]
                runs.append({"name": fields[1], "setting": values[:len(SETTINGS)],
                             "bank": values[len(SETTINGS)], "steps": [], "outputs": []})
            elif fields[0] == "S":
                runs[-1]["steps"].append([int(v, 16) for v in fields[1:]])
            elif fields[0] == "O":
                runs[-1]["outputs"].append(" ".join(f"{int(v, 16):x}" for v in fields[1:]))
            else:
                sys.exit(f"foe_check.py: unparsed line: {line.strip()}")
    return runs


def model_run(run, sizes):
    cfg = replace(Config(), **dict(zip(SETTINGS, run["setting"])), pilot_bank=1)
    symbols = sizes.symbols
    foe = Foe(sizes)
    foe.foe_bank = 1
    mask = (1 << POS_W) - 1
    expected = []
    for sb_word, data_word, run_bit, valid, target, sel, pos in run["steps"]:
        sb = unpack_sb(sb_word)
        data = unpack_complex(data_word, (2, symbols), SYM_W)
        mimo_out = (data, sb) if sb.live else None
        map_state = (valid, target, [sel & 1, (sel >> 1) & 1], [pos & mask, (pos >> POS_W) & mask])
        out = foe.step(mimo_out, cfg, run_bit, map_state, [0, run["bank"]])
        if out is None or out.sb is None:
            expected.append("-")
            continue
        expected.append(" ".join(f"{value:x}" for value in (
            out.sb.seq, pack_complex(out.data, SYM_W), pack_ksb(out.ksb_mark, out.ksb_known),
            pack_phase(out.phase), foe.freq & 0xFFFF, foe.loaded, foe.perr)))
    return expected


def main(argv=None):
    parser = argparse.ArgumentParser(description="compare a dl_foe testbench log with the model")
    parser.add_argument("log")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    args = parser.parse_args(argv)
    runs = read_runs(args.log)
    if not runs:
        sys.exit("foe_check.py: no runs in the log")
    sizes = build(args.build)
    passed = failed = 0
    for run in runs:
        expected = model_run(run, sizes)
        run_failed = 0 if run["outputs"] else 1
        for index, got in enumerate(run["outputs"]):
            want = expected[index] if index < len(expected) else "missing"
            if got == want or want == "-":
                passed += got == want
                continue
            run_failed += 1
            if failed + run_failed <= 5:
                print(f"{run['name']} step {index}: rtl {got} model {want}")
        failed += run_failed
    print(f"TEST tb_foe model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
