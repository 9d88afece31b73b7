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
from dl_model.params import LAT_FOE, POS_W, SYM_W, build  # noqa: E402
from dl_model.unitio import (pack_complex, pack_ksb, pack_phase, unpack_complex,  # noqa: E402
                             unpack_sb)

SETTINGS = ("fmt", "foe_kp_shift", "foe_ki_shift", "foe_freeze", "pilot_period", "pilot_groups", "foe_hdr_avg")


# =============================================================================
# Log: X per run, S per step in, O per step out with the status after it
# =============================================================================
def read_runs(path):
    runs = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "X" and len(fields) == len(SETTINGS) + 3:
                    values = [int(v, 16) for v in fields[2:]]
                    runs.append({"name": fields[1], "setting": values[:len(SETTINGS)],
                                 "bank": values[len(SETTINGS)], "steps": [], "outputs": []})
                elif fields[0] == "S" and runs and len(fields) == 8:
                    runs[-1]["steps"].append([int(v, 16) for v in fields[1:]])
                elif fields[0] == "O" and runs and len(fields) == 9:
                    runs[-1]["outputs"].append(" ".join(f"{int(v, 16):x}" for v in fields[1:]))
                else:
                    raise ValueError
            except ValueError:
                sys.exit(f"foe_check.py: unparsed line: {line.strip()}")
    return runs


def model_run(run, sizes, gains=None):
    setting = dict(zip(SETTINGS, run["setting"]))
    if gains is not None:
        setting["foe_kp_shift"], setting["foe_ki_shift"] = gains
    cfg = replace(Config(), **setting, pilot_bank=1)
    symbols = sizes.symbols
    width = 2 * 2 * symbols * SYM_W
    if any(data_word >> width for _, data_word, *_ in run["steps"]):
        sys.exit(f"foe_check.py: {run['name']}: data words wider than the {sizes.name} build")
    foe = Foe(sizes)
    foe.foe_bank = 1
    mask = (1 << POS_W) - 1
    expected = []
    run["loop"] = []
    for sb_word, data_word, run_bit, valid, target, sel, pos in run["steps"]:
        sb = unpack_sb(sb_word)
        data = unpack_complex(data_word, (2, symbols), SYM_W)
        mimo_out = (data, sb) if sb.live else None
        map_state = (valid, target, [sel & 1, (sel >> 1) & 1], [pos & mask, (pos >> POS_W) & mask])
        out = foe.step(mimo_out, cfg, run_bit, map_state, [0, run["bank"]])
        run["loop"].append((foe.freq, foe.perr))
        if out is None or out.sb is None:
            expected.append("-")
            continue
        expected.append(" ".join(f"{value:x}" for value in (
            out.sb.seq, pack_complex(out.data, SYM_W), pack_ksb(out.ksb_mark, out.ksb_known),
            pack_phase(out.phase), foe.freq & 0xFFFF, foe.loaded, foe.perr, foe.final)))
    return expected


def compare_run(run, sizes):
    """Mismatches of one run. A step shows a block exactly when the block
    entering LAT_FOE steps earlier was live."""
    expected = model_run(run, sizes)
    steps, outputs = run["steps"], run["outputs"]
    if not outputs or len(outputs) != len(steps):
        return 0, [f"{run['name']}: {len(steps)} steps in, {len(outputs)} out"]
    passed, differences = 0, []
    for index, got in enumerate(outputs):
        shown = index >= LAT_FOE and unpack_sb(steps[index - LAT_FOE][0]).live
        want = expected[index]
        if not shown and want == "-":
            continue
        if shown and got == want:
            passed += 1
            continue
        differences.append(f"{run['name']} step {index}: rtl {got} model {want}")
    return passed, differences


def main(argv=None):
    parser = argparse.ArgumentParser(description="compare a dl_foe testbench log with the model")
    parser.add_argument("log")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    parser.add_argument("--gains", type=int, nargs=2, metavar=("KP", "KI"),
                        help="replay the input with these loop shifts and report the loop, no comparison")
    args = parser.parse_args(argv)
    if not os.path.isfile(args.log):
        sys.exit(f"foe_check.py: no log {args.log}")
    runs = read_runs(args.log)
    if not runs:
        sys.exit("foe_check.py: no runs in the log")
    sizes = build(args.build)
    if args.gains is not None:
        for run in runs:
            model_run(run, sizes, args.gains)
            settled = sum(freq for freq, _ in run["loop"][-400:]) / 400
            print(f"{run['name']}: kp {args.gains[0]} ki {args.gains[1]}, mean frequency over the "
                  f"last 400 blocks {settled:.1f}, pilot error {run['loop'][-1][1]}")
        return 0
    passed = failed = 0
    for run in runs:
        run_passed, differences = compare_run(run, sizes)
        for line in differences[:max(0, 5 - failed)]:
            print(line)
        print(f"{run['name']}: {run_passed} blocks match, {len(differences)} differ")
        passed += run_passed
        failed += len(differences)
    print(f"TEST tb_foe model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
