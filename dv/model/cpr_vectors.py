#!/usr/bin/env python3
# =============================================================================
# cpr_vectors.py : QAM unit vectors and expected outputs for dl_cpr and dl_err
# =============================================================================

import argparse
import math
import os
import pickle
import sys
from dataclasses import dataclass, replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.config import Config  # noqa: E402
from dl_model.cpr import Cpr  # noqa: E402
from dl_model.err import STATE_TRACK, Err  # noqa: E402
from dl_model.fixed import sat  # noqa: E402
from dl_model.foe import MARK_DATA, MARK_PILOT, FoeOut  # noqa: E402
from dl_model.interp import Block  # noqa: E402
from dl_model.params import SYM_W, build  # noqa: E402
from dl_model.qam import KNOWN_LEVEL, grid  # noqa: E402
from dl_model.unitio import pack_complex, pack_dec, pack_fields, pack_ksb, pack_phase, pack_sb  # noqa: E402

# Code 3 is named to check that it acts as QPSK and CMA
FORMATS = {"qpsk": 0, "16qam": 1, "64qam": 2, "3": 3}
MODES = {"cma": 0, "rde": 1, "dd": 2, "3": 3}


@dataclass
class Stimulus:
    steps: list
    sent_index: np.ndarray
    phase: np.ndarray


# =============================================================================
# Symbols at the dl_cpr input
# =============================================================================
def grid_symbols(fmt, count, ebn0_db, rng):
    """Level indices and grid symbols with AWGN at the Eb/N0 of the format."""
    levels, step = grid(fmt)
    index = rng.integers(0, levels, size=(2, count, 2))
    clean = (2 * index - levels + 1) * step
    power = np.mean(np.abs(clean[..., 0] + 1j * clean[..., 1]) ** 2)
    bits = 2 * (levels.bit_length() - 1)
    sigma = math.sqrt(power / (10 ** (ebn0_db / 10) * bits) / 2)
    noise = sigma * (rng.normal(size=(2, count)) + 1j * rng.normal(size=(2, count)))
    return index, clean[..., 0] + 1j * clean[..., 1], noise


def cpr_stimulus(sizes, fmt, blocks, ebn0_db, linewidth, seed, phase=0.0, fill=8, foe_step=0, switch=None,
                 pilots=0):
    """Void fill steps, then live blocks numbered from 0 as after a reset.

    linewidth is the laser linewidth times the symbol period, phase the start
    phase in turns, foe_step the NCO phase step per symbol shown on foe_phase.
    switch (seq, fmt) sends the other format from block seq on. pilots P
    marks every P-th symbol of each output as a pilot, sent as a QPSK point
    on the reference ring.
    """
    rng = np.random.default_rng(seed)
    symbols = sizes.symbols
    count = blocks * symbols
    index, clean, noise = grid_symbols(fmt, count, ebn0_db, rng)
    if switch is not None:
        first = switch[0] * symbols
        late_index, late_clean, late_noise = grid_symbols(switch[1], count, ebn0_db, rng)
        index[:, first:] = late_index[:, first:]
        clean[:, first:] = late_clean[:, first:]
        noise[:, first:] = late_noise[:, first:]
    marks = np.full((2, count), MARK_DATA, dtype=np.int64)
    codes = np.zeros((2, count), dtype=np.int64)
    if pilots:
        known = np.arange(count) % pilots == pilots // 2
        codes[:, known] = rng.integers(0, 4, size=(2, int(known.sum())))
        marks[:, known] = MARK_PILOT
        point = KNOWN_LEVEL * ((1 - 2 * (codes & 1)) + 1j * (1 - 2 * ((codes >> 1) & 1)))
        clean = np.where(marks == MARK_PILOT, point, clean)
    walk = np.cumsum(rng.normal(0, math.sqrt(2 * math.pi * linewidth), size=(2, count)), axis=1)
    angle = 2 * math.pi * phase + walk
    noisy = clean * np.exp(1j * angle) + noise
    x = sat(np.floor(np.stack([noisy.real, noisy.imag], axis=-1) + 0.5).astype(np.int64), SYM_W)

    steps = [None] * fill
    nco = 0
    for b in range(blocks):
        lanes = slice(b * symbols, (b + 1) * symbols)
        foe_phase = (nco + foe_step * np.arange(symbols)) % 65536
        nco = (nco + foe_step * symbols) % 65536
        steps.append(FoeOut(b, Block(b), x[:, lanes], marks[:, lanes], codes[:, lanes], foe_phase, True))
    return Stimulus(steps, index, angle)


def staged_config(base, change, target):
    """Active configuration per block sequence, with one commit at target."""
    def at(seq):
        return change if change is not None and seq is not None and seq >= target else base
    return at


# =============================================================================
# Vector files
# =============================================================================
def write_cpr(out_dir, steps, sizes, cfg_at, header):
    """Returns the live dl_cpr output of every step, None elsewhere."""
    cpr = Cpr(sizes)
    lines = list(header)
    expect, text, outputs = [], [], []
    for index, step in enumerate(steps):
        if step is None or not step.live:
            sb = 0 if step is None else pack_sb(step.sb)
            lines.append(f"S {sb:x} 0 0 0")
        else:
            lines.append(f"S {pack_sb(step.sb):x} {pack_complex(step.data, SYM_W):x} "
                         f"{pack_ksb(step.ksb_mark, step.ksb_known):x} {pack_phase(step.phase):x}")
        out = cpr.step(step, cfg_at(None if step is None else step.sb.seq))
        if out is None or not out.live:
            expect.append(None)
            text.append(f"E {index} -")
            outputs.append(None)
            continue
        outputs.append(out)
        record = (out.sb.seq, pack_complex(out.r, SYM_W), pack_dec(out.dec), pack_phase(out.theta))
        expect.append(record)
        text.append(f"E {index} {record[0]:x} {record[1]:x} {record[2]:x} {record[3]:x} "
                    f"{pack_fields(out.jump.astype(int), 1):x} {pack_ksb(out.ksb_mark, out.ksb_known):x}")
    save(out_dir, "cpr", lines, expect, text)
    return outputs


def write_err(out_dir, outputs, sizes, cfg_at, modes, header, state=STATE_TRACK):
    err = Err(sizes)
    lines = list(header)
    expect, text = [], []
    for index, out in enumerate(outputs):
        mode = modes(None if out is None else out.sb.seq)
        if out is None:
            lines.append(f"S 0 0 0 0 1 {mode} {state} 0")
            result = err.step(None, 1, cfg_at(None), mode, state=state)
        else:
            lines.append(f"S {pack_sb(out.sb):x} {pack_complex(out.r, SYM_W):x} {pack_phase(out.theta):x} "
                         f"{pack_dec(out.dec):x} 1 {mode} {state} {pack_ksb(out.ksb_mark, out.ksb_known):x}")
            result = err.step(out, 1, cfg_at(out.sb.seq), mode, state=state)
        if result is None:
            expect.append(None)
            text.append(f"E {index} -")
        else:
            expect.append((result[0], pack_complex(result[2], 8)))
            text.append(f"E {index} {result[0]:x} {expect[-1][1]:x}")
    save(out_dir, "err", lines, expect, text)


def save(out_dir, unit, lines, expect, text):
    with open(os.path.join(out_dir, f"{unit}_in.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, f"{unit}_expect.pkl"), "wb") as handle:
        pickle.dump(expect, handle)
    with open(os.path.join(out_dir, f"{unit}_expect.txt"), "w") as handle:
        handle.write("\n".join(text) + "\n")
    print(f"{unit}: {len(lines)} lines, {sum(e is not None for e in expect)} expected records")


def main():
    parser = argparse.ArgumentParser(description="dl_cpr and dl_err unit vectors from the model")
    parser.add_argument("out_dir")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced"))
    parser.add_argument("--fmt", default="16qam", choices=sorted(FORMATS))
    parser.add_argument("--window", type=int, default=32)
    parser.add_argument("--bps", action="store_true", help="blind phase search for QPSK")
    parser.add_argument("--blocks", type=int, default=200)
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--linewidth", type=float, default=1e-4, help="linewidth times symbol period")
    parser.add_argument("--phase", type=float, default=0.1, help="start phase in turns")
    parser.add_argument("--foe-step", type=int, default=0, help="foe_phase step per symbol")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pilots", type=int, default=0, help="mark every P-th symbol as a pilot")
    parser.add_argument("--change", nargs=4, metavar=("TARGET", "FMT", "WINDOW", "BPS"),
                        help="commit a new format, window and search bit at block TARGET")
    parser.add_argument("--mode", default="dd", choices=sorted(MODES), help="ctl.err_mode of dl_err")
    parser.add_argument("--mode-change", nargs=2, metavar=("TARGET", "MODE"),
                        help="ctl.err_mode from block TARGET on")
    parser.add_argument("--state", type=int, default=STATE_TRACK, help="ctl.state of dl_err (ACQ_TRACK = 6)")
    parser.add_argument("--cma-radius", type=int, default=512)
    parser.add_argument("--force", choices=sorted(MODES), help="err_force with this err_mode")
    args = parser.parse_args()

    sizes = build(args.build)
    fmt = FORMATS[args.fmt]
    force = MODES[args.force] if args.force else 0
    base = replace(Config(), fmt=fmt, cpr_window=args.window, cpr_bps=int(args.bps),
                   cma_radius=args.cma_radius, err_force=int(args.force is not None), err_mode=force)
    header = [f"F {fmt} {args.window} {int(args.bps)} {args.cma_radius} {base.err_force} {force}"]
    change, target = None, 0
    if args.change:
        target = int(args.change[0])
        change = replace(base, fmt=FORMATS[args.change[1]], cpr_window=int(args.change[2]),
                         cpr_bps=int(args.change[3]))
        header.append(f"C {target:x} {change.fmt} {change.cpr_window} {change.cpr_bps}")
    cfg_at = staged_config(base, change, target)

    mode = MODES[args.mode]
    if args.mode_change:
        mode_target, late = int(args.mode_change[0]), MODES[args.mode_change[1]]
    else:
        mode_target, late = None, mode

    def modes(seq):
        return late if mode_target is not None and seq is not None and seq >= mode_target else mode

    switch = None if change is None else (target, change.fmt)
    stimulus = cpr_stimulus(sizes, fmt, args.blocks, args.ebn0, args.linewidth, args.seed, args.phase,
                            foe_step=args.foe_step, switch=switch, pilots=args.pilots)
    os.makedirs(args.out_dir, exist_ok=True)

    # dl_err takes what dl_cpr presents, one record per step
    outputs = write_cpr(args.out_dir, stimulus.steps, sizes, cfg_at, header)
    write_err(args.out_dir, outputs, sizes, cfg_at, modes, header, args.state)
    return 0


if __name__ == "__main__":
    sys.exit(main())
