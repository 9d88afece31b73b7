#!/usr/bin/env python3
# =============================================================================
# run_model.py : run the bit-true model on a testbench input file
# =============================================================================

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.params import SLOT_W, TUSER_W, build, build_for_data_width  # noqa: E402
from dl_model.top import Top  # noqa: E402
from dl_model.vectors import read_input, write_beats, write_cycle_slips, write_snapshots  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="bit-true model of dl_top")
    parser.add_argument("run_dir")
    parser.add_argument("--build", choices=("full", "reduced", "formal"),
                        help="build sizes (default: from the width of the I words)")
    parser.add_argument("--progress", type=int, default=0, help="report every N cycles")
    parser.add_argument("--trace", action="store_true", help="print acquisition and lock changes")
    args = parser.parse_args()

    cycles, data_bits = read_input(os.path.join(args.run_dir, "input.txt"))
    if args.build:
        sizes = build(args.build)
    elif data_bits:
        sizes = build_for_data_width(data_bits)
    else:
        sizes = build("full")

    top = Top(sizes)
    started = time.time()
    last = None
    for index, cycle in enumerate(cycles):
        top.step_cycle(cycle)
        if args.trace:
            now = (top.dp.mon.state, top.dp.frame.state, top.in_reset)
            if now != last:
                print(f"cycle {index}: acq {now[0]} frame {now[1]} reset {int(now[2])} "
                      f"rel {top.dp.gearbox.rel_seq} beats {len(top.fifo.accepted)}")
                last = now
        if args.progress and index % args.progress == 0:
            print(f"cycle {index} state {top.dp.mon.state} frame {top.dp.frame.state} "
                  f"beats {len(top.fifo.accepted)} ({time.time() - started:.1f} s)", flush=True)

    taps_bits = 4 * sizes.max_taps * 20
    write_beats(os.path.join(args.run_dir, "model_beats.txt"), top.beats(), sizes.symbols, SLOT_W, TUSER_W)
    write_snapshots(os.path.join(args.run_dir, "model_snapshots.txt"), top.snapshots, taps_bits)
    write_cycle_slips(os.path.join(args.run_dir, "model_cycle_slips.txt"), top.cycle_slips)
    with open(os.path.join(args.run_dir, "model_labels.txt"), "w") as handle:
        handle.writelines(f"{bits} {word:x}\n" for bits, word in top.labels)
    print(f"model: {len(cycles)} cycles, {len(top.fifo.accepted)} beats, "
          f"{len(top.snapshots)} snapshots, {sum(n for _, n in top.cycle_slips)} cycle slips, "
          f"build {sizes.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
