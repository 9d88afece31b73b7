#!/usr/bin/env python3
# =============================================================================
# demap_vectors.py : dl_demap unit vectors and beat check
# =============================================================================

import argparse
import os
import sys
from collections import deque
from dataclasses import dataclass
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.config import Config  # noqa: E402
from dl_model.demap import OutputFifo, Packer  # noqa: E402
from dl_model.foe import MARK_DATA, MARK_HEADER, MARK_PILOT  # noqa: E402
from dl_model.frame import FrmOut  # noqa: E402
from dl_model.interp import Block  # noqa: E402
from dl_model.params import SYM_W, build  # noqa: E402
from dl_model.qam import THRESHOLDS, decision_code, grid, grid_format, level_value  # noqa: E402
from dl_model.top import CfgStage  # noqa: E402
from dl_model.unitio import (pack_complex, pack_dec, pack_ksb, pack_sb,  # noqa: E402
                             unpack_complex, unpack_fields, unpack_ksb, unpack_sb)
from dl_model.vectors import Beat, beat_line, read_beats  # noqa: E402

FORMATS = {"qpsk": 0, "16qam": 1, "64qam": 2, "3": 3}
DRAIN_CYCLES = 64


@dataclass
class Line:
    frm: object
    track: int
    nv: int
    pend: int
    target: int
    fmt: int


# =============================================================================
# Stimulus
# =============================================================================
def rail_values(fmt, shape, rng):
    """Grid points with noise, threshold values and full-scale values mixed."""
    levels, step = grid(fmt)
    reach = int(step)
    index = rng.integers(0, levels, size=shape)
    near = level_value(index, fmt) + rng.integers(-reach, reach + 1, size=shape)
    thresholds = np.array(THRESHOLDS[grid_format(fmt)], dtype=np.int64)
    edges = thresholds[rng.integers(0, len(thresholds), size=shape)] + rng.integers(-1, 2, size=shape)
    wide = rng.integers(-512, 512, size=shape)
    pick = rng.integers(0, 8, size=shape)
    values = np.select([pick < 5, pick < 7], [near, edges], wide)
    return np.clip(values, -512, 511)


def noise_value(rng):
    choice = int(rng.integers(0, 6))
    if choice == 0:
        return int(rng.integers(0, 4))
    if choice == 1:
        return 1 << int(rng.integers(0, 16))
    return int(rng.integers(0, 1 << int(rng.integers(4, 17))))


def stimulus(sizes, args, rng):
    """One line per step: void fill, superframes, a stop, format commits."""
    symbols = sizes.symbols
    fmt = FORMATS[args.fmt]
    change = FORMATS[args.change_fmt] if args.change_fmt else None
    lines = [Line(None, 0, 1024, 0, 0, fmt) for _ in range(4)]
    committed, pend, target = fmt, 0, 0
    for seq in range(args.blocks):
        if change is not None and seq == args.change_at - 6:
            committed, pend, target = change, 1, args.change_at
        current = committed if (change is None or seq < args.change_at) else change
        position = seq % args.superframe
        mark = np.full((2, symbols), MARK_DATA, dtype=np.int64)
        if position == 0:
            mark[:] = MARK_HEADER
        elif position % 2 == 0:
            mark[:, rng.integers(0, symbols)] = MARK_PILOT
        r = rail_values(current, (2, symbols, 2), rng)
        frm = FrmOut(Block(seq), True, position == 0, seq == args.abort_at, r,
                     decision_code(r, current), mark, np.zeros_like(mark))
        track = int(not (args.stop_at <= seq < args.stop_at + 2))
        lines.append(Line(frm, track, noise_value(rng), pend, target, committed))
        if pend and seq == target:
            pend = 0
    return lines, fmt


def write_lines(path, lines, reset_fmt):
    with open(path, "w") as handle:
        handle.write(f"F {reset_fmt}\n")
        for line in lines:
            tail = f"{line.track} {line.nv:x} {line.pend} {line.target:x} {line.fmt}"
            frm = line.frm
            if frm is None:
                handle.write(f"S 0 0 0 0 0 0 0 {tail}\n")
            else:
                handle.write(f"S {pack_sb(frm.sb):x} {int(frm.valid)} {int(frm.sf_start)} {int(frm.abort)} "
                             f"{pack_complex(frm.r, SYM_W):x} {pack_dec(frm.dec):x} "
                             f"{pack_ksb(frm.ksb_mark, frm.ksb_known):x} {tail}\n")


def read_lines(path, symbols):
    reset_fmt, lines = 0, []
    with open(path) as handle:
        for text in handle:
            fields = text.split()
            if not fields:
                continue
            if fields[0] == "F" and len(fields) == 2:
                reset_fmt = int(fields[1])
                continue
            if fields[0] != "S" or len(fields) != 13:
                sys.exit(f"demap_vectors.py: unparsed line: {text.strip()}")
            values = [int(v, 16) for v in fields[1:]]
            sb = unpack_sb(values[0])
            frm = None
            if values[0]:
                r = unpack_complex(values[4], (2, symbols), SYM_W)
                mark, known = unpack_ksb(values[6], symbols)
                dec = unpack_fields(values[5], (2, symbols), 6)
                frm = FrmOut(sb, bool(values[1]), bool(values[2]), bool(values[3]), r, dec, mark, known)
            lines.append(Line(frm, values[7], values[8], values[9], values[10], values[11]))
    return reset_fmt, lines


# =============================================================================
# Model of the replay harness: one step per cycle, tready high
# =============================================================================
def expected_beats(sizes, reset_fmt, lines):
    csr = SimpleNamespace(pend=False, target=0, cfg=Config(fmt=reset_fmt))
    stage = CfgStage(csr)
    packer = Packer(sizes)
    fifo = OutputFifo(sizes)
    pending = deque()
    for line in lines + [None] * DRAIN_CYCLES:
        if line is not None:
            csr.pend, csr.target, csr.cfg = bool(line.pend), line.target, Config(fmt=line.fmt)
            frm = line.frm
            live = frm is not None and bool(frm.sb.live)
            fmt = stage.at(frm.sb.seq if live else None).fmt
            pending.extend(packer.step(frm, line.track, line.nv, grid_format(fmt)))
        fifo.cycle(pending.popleft() if pending else None, True)
    return [Beat(*entry) for entry in fifo.accepted]


def show(beat):
    if beat is None:
        return "none"
    return f"data {beat.tdata:x} keep {beat.tkeep:x} last {beat.tlast} user {beat.tuser:x}"


def compare(expected, seen, report):
    passed = failed = 0
    for index in range(max(len(expected), len(seen))):
        want = expected[index] if index < len(expected) else None
        got = seen[index] if index < len(seen) else None
        if want == got:
            passed += 1
            continue
        failed += 1
        if failed <= 5:
            report(f"beat {index}: rtl {show(got)} model {show(want)}")
    return passed, failed


# =============================================================================
# Command line
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="dl_demap unit vectors from the model, and their check")
    commands = parser.add_subparsers(dest="command", required=True)
    write = commands.add_parser("write", help="demap_in.txt and demap_expect.txt")
    write.add_argument("out_dir")
    write.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    write.add_argument("--fmt", default="16qam", choices=sorted(FORMATS))
    write.add_argument("--change-fmt", choices=sorted(FORMATS), help="format committed later")
    write.add_argument("--change-at", type=int, default=67, help="target block of the commit")
    write.add_argument("--blocks", type=int, default=160)
    write.add_argument("--superframe", type=int, default=20, help="blocks per superframe")
    write.add_argument("--abort-at", type=int, default=-1, help="block with in.abort set")
    write.add_argument("--stop-at", type=int, default=-1, help="first of two blocks with ctl.track low")
    write.add_argument("--seed", type=int, default=1)
    check = commands.add_parser("check", help="beats.txt of the harness against the model")
    check.add_argument("run_dir")
    check.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    args = parser.parse_args()

    sizes = build(args.build)
    if args.command == "write":
        os.makedirs(args.out_dir, exist_ok=True)
        lines, reset_fmt = stimulus(sizes, args, np.random.default_rng(args.seed))
        write_lines(os.path.join(args.out_dir, "demap_in.txt"), lines, reset_fmt)
        beats = expected_beats(sizes, reset_fmt, lines)
        with open(os.path.join(args.out_dir, "demap_expect.txt"), "w") as handle:
            for beat in beats:
                handle.write(beat_line(beat, sizes.symbols, 60, 4) + "\n")
        print(f"demap: {len(lines)} steps, {len(beats)} expected beats")
        return 0

    reset_fmt, lines = read_lines(os.path.join(args.run_dir, "demap_in.txt"), sizes.symbols)
    if not lines:
        sys.exit("demap_vectors.py: no steps in demap_in.txt")
    beats_path = os.path.join(args.run_dir, "beats.txt")
    if not os.path.exists(beats_path):
        sys.exit("demap_vectors.py: no beats.txt")
    passed, failed = compare(expected_beats(sizes, reset_fmt, lines), read_beats(beats_path), print)
    print(f"TEST tb_demap model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
