#!/usr/bin/env python3
# =============================================================================
# mon_vectors.py : acquisition vectors and expected controls for dl_mon
# =============================================================================

import argparse
import os
import pickle
import sys
from dataclasses import replace
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.config import Config  # noqa: E402
from dl_model.interp import Block  # noqa: E402
from dl_model.mon import Mon  # noqa: E402
from dl_model.params import build  # noqa: E402
from dl_model.unitio import pack_complex, pack_sb  # noqa: E402

FORMATS = {"qpsk": 0, "16qam": 1, "64qam": 2, "3": 3}
DWELL   = (4, 6, 8, 5, 3, 7, 0)
TIMEOUT = (0, 60, 0, 0, 40, 0, 0)


# =============================================================================
# Lock inputs per cycle
# =============================================================================
def lock_script(cycles, seed):
    """Random runs of AGC settling, timing lock, frame lock and frame loss."""
    rng = np.random.default_rng(seed)
    settled = np.zeros(cycles, dtype=np.int64)
    ted_lock = np.zeros(cycles, dtype=np.int64)
    lock = np.zeros(cycles, dtype=np.int64)
    loss = np.zeros(cycles, dtype=np.int64)
    position = 0
    while position < cycles:
        length = int(rng.integers(5, 120))
        span = slice(position, position + length)
        settled[span] = rng.random() < 0.8
        ted_lock[span] = rng.integers(0, 20) if rng.random() < 0.7 else rng.integers(40, 256)
        lock[span] = rng.random() < 0.6
        position += length
    loss[rng.choice(cycles, size=max(1, cycles // 150), replace=False)] = 1
    return settled, ted_lock, lock, loss


def error_script(cycles, symbols, seed):
    """Runs of equalizer error levels and of the dl_foe lock status."""
    rng = np.random.default_rng(seed + 1000)
    valid = np.zeros(cycles, dtype=np.int64)
    error = np.zeros((cycles, 2, symbols, 2), dtype=np.int64)
    loaded = np.zeros(cycles, dtype=np.int64)
    perr = np.zeros(cycles, dtype=np.int64)
    position = 0
    while position < cycles:
        length = int(rng.integers(20, 400))
        span = slice(position, position + length)
        count = len(range(cycles)[span])
        limit = int(rng.choice((3, 12, 30, 127)))
        valid[span] = rng.random(count) < 0.9
        error[span] = rng.integers(-limit, limit + 1, size=(count, 2, symbols, 2))
        loaded[span] = rng.random() < 0.7
        perr[span] = rng.integers(0, 1800) if rng.random() < 0.6 else rng.integers(2049, 65536)
        position += length
    return valid, error, loaded, perr


def main():
    parser = argparse.ArgumentParser(description="dl_mon acquisition vectors from the model")
    parser.add_argument("out_dir")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced"))
    parser.add_argument("--fmt", default="64qam", choices=sorted(FORMATS))
    parser.add_argument("--cycles", type=int, default=3000)
    parser.add_argument("--change", nargs=2, metavar=("TARGET", "FMT"),
                        help="commit another format at block TARGET")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    sizes = build(args.build)
    base = replace(Config(), fmt=FORMATS[args.fmt], dwell=DWELL, timeout=TIMEOUT, ted_lock_thresh=32)
    change, target = None, 0
    header = [f"F {base.fmt} {base.ted_lock_thresh} " + " ".join(str(v) for v in DWELL + TIMEOUT)]
    if args.change:
        target = int(args.change[0])
        change = replace(base, fmt=FORMATS[args.change[1]])
        header.append(f"K {target:x} {change.fmt}")

    settled, ted_lock, lock, loss = lock_script(args.cycles, args.seed)
    err_valid, error, loaded, perr = error_script(args.cycles, sizes.symbols, args.seed)
    mon = Mon(sizes, base)
    zero = np.zeros((2, sizes.symbols, 2), dtype=np.int64)
    marks = np.zeros((2, sizes.symbols), dtype=np.int64)
    lines, expect = list(header), []
    for cycle in range(args.cycles):
        sb = Block(cycle, ted_lock=int(ted_lock[cycle]))
        frm = SimpleNamespace(sb=sb, valid=False, sf_start=False, r=zero, ksb_mark=marks, ksb_known=marks)
        # The step of the target block still decides with the old values
        cfg = change if change is not None and cycle > target else base
        lines.append(f"C 1 {settled[cycle]} {lock[cycle]} {loss[cycle]} {pack_sb(sb):x} 0 0 0 0 "
                     f"{err_valid[cycle]} {pack_complex(error[cycle], 8):x} {loaded[cycle]} {perr[cycle]:x}")
        if loss[cycle]:
            mon.note_loss()
        ctl = mon.step(frm, settled[cycle], lock[cycle], cfg, (cycle, bool(err_valid[cycle]), error[cycle]),
                       int(loaded[cycle]), int(perr[cycle]))
        expect.append((ctl.state, ctl.eq_init, ctl.smp_target, ctl.track, ctl.ted_run, ctl.nv, ctl.err_mode))

    os.makedirs(args.out_dir, exist_ok=True)
    with open(os.path.join(args.out_dir, "mon_in.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out_dir, "mon_expect.pkl"), "wb") as handle:
        pickle.dump(expect, handle)
    states = sorted({e[0] for e in expect})
    print(f"mon: {len(lines)} lines, states visited {states}, restarts {mon.restarts}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
