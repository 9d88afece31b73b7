#!/usr/bin/env python3
# =============================================================================
# foe_vectors.py : dl_foe replay vectors of a 16QAM or 64QAM superframe stream
# =============================================================================

import argparse
import os
import pickle
import sys
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.config import reset_config  # noqa: E402
from dl_model.fixed import sat  # noqa: E402
from dl_model.foe import Foe, known_points  # noqa: E402
from dl_model.interp import Block  # noqa: E402
from dl_model.params import HDR_LEN, POS_W, SYM_W, build  # noqa: E402
from dl_model.qam import FMT_16QAM, FMT_64QAM, FMT_QPSK, GRID, KNOWN_LEVEL  # noqa: E402
from dl_model.unitio import pack_complex, pack_ksb, pack_phase, pack_sb  # noqa: E402

FORMATS = {"qpsk": FMT_QPSK, "16qam": FMT_16QAM, "64qam": FMT_64QAM}


def pilot_bank(rng):
    codes = rng.integers(0, 4, size=(2, HDR_LEN + 128))
    bits = 0
    for out in range(2):
        for i in range(HDR_LEN):
            bits |= int(codes[out, i]) << (128 * out + 2 * i)
        for k in range(128):
            bits |= int(codes[out, HDR_LEN + k]) << (256 + 256 * out + 2 * k)
    return bits, codes


def stream(args, codes, rng, count):
    """Grid data with known symbols on the reference ring, turned by the offset, with AWGN."""
    levels, step = GRID[FORMATS[args.fmt]]
    grid = (2 * np.arange(levels) - levels + 1) * step
    length = HDR_LEN + args.period * args.groups
    position = (np.arange(count) + args.shift) % length
    points = grid[rng.integers(0, levels, size=(2, count, 2))].astype(float)
    ring = KNOWN_LEVEL
    for out in range(2):
        header = position < HDR_LEN
        pilot = ~header & ((position - HDR_LEN) % args.period == 0)
        index = np.where(header, position, HDR_LEN + (position - HDR_LEN) // args.period)
        known = ring * known_points(codes[out, index])
        points[out] = np.where((header | pilot)[:, None], known, points[out])
    phase = 2 * np.pi * (args.offset * np.arange(count) + rng.uniform())
    value = (points[..., 0] + 1j * points[..., 1]) * np.exp(1j * phase)
    value += args.noise * (rng.normal(size=value.shape) + 1j * rng.normal(size=value.shape))
    return sat(np.round(np.stack([value.real, value.imag], axis=-1)).astype(np.int64), SYM_W)


def main():
    parser = argparse.ArgumentParser(description="dl_foe vectors for tb_foe_replay")
    parser.add_argument("out_dir")
    parser.add_argument("--fmt", default="16qam", choices=sorted(FORMATS))
    parser.add_argument("--blocks", type=int, default=600)
    parser.add_argument("--offset", type=float, default=0.01, help="turns per symbol")
    parser.add_argument("--noise", type=float, default=4.0, help="LSB per rail")
    parser.add_argument("--period", type=int, default=16)
    parser.add_argument("--groups", type=int, default=12)
    parser.add_argument("--shift", type=int, default=40, help="superframe position of the first symbol")
    parser.add_argument("--target", type=int, default=10, help="block of the mapping")
    parser.add_argument("--kp", type=int, default=9)
    parser.add_argument("--ki", type=int, default=12)
    parser.add_argument("--run-low", type=int, nargs=2, default=(0, 0), metavar=("FIRST", "LAST"),
                        help="steps with foe_run low")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    args = parser.parse_args()

    sizes = build(args.build)
    s = sizes.symbols
    rng = np.random.default_rng(args.seed)
    bits, codes = pilot_bank(rng)
    y = stream(args, codes, rng, args.blocks * s)
    cfg = replace(reset_config(), fmt=FORMATS[args.fmt], pilot_period=args.period, pilot_groups=args.groups,
                  pilot_bank=1, foe_kp_shift=args.kp, foe_ki_shift=args.ki)
    length = HDR_LEN + args.period * args.groups
    pos = (args.shift + args.target * s) % length
    map_state = (1, args.target, [0, 1], [pos, pos])

    foe = Foe(sizes)
    foe.foe_bank = 1
    lines = [f"P {bits:x} {args.period | (args.groups << 8):x}", f"F {cfg.fmt:x} {args.kp:x} {args.ki:x}"]
    expect = []
    loads = []
    for n in range(args.blocks):
        block = Block(n)
        data = y[:, n * s:(n + 1) * s]
        run = 0 if args.run_low[0] <= n < args.run_low[1] else 1
        lines.append(f"S {pack_sb(block):x} {pack_complex(data, SYM_W):x} {run} 1 {args.target:x} 2 "
                     f"{pos | (pos << POS_W):x}")
        loaded = foe.loaded
        out = foe.step((data, block), cfg, run, map_state, [0, bits])
        if foe.loaded and not loaded:
            loads.append(n)
        expect.append(None if out is None or out.sb is None else (
            out.sb.seq, pack_complex(out.data, SYM_W), pack_ksb(out.ksb_mark, out.ksb_known), pack_phase(out.phase)))

    os.makedirs(args.out_dir, exist_ok=True)
    with open(os.path.join(args.out_dir, "foe_in.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out_dir, "foe_expect.pkl"), "wb") as handle:
        pickle.dump(expect, handle)
    print(f"foe: {len(expect)} steps, loads in steps {loads}, final F {foe.freq}, perr {foe.perr}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
