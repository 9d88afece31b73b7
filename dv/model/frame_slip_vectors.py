#!/usr/bin/env python3
# =============================================================================
# frame_slip_vectors.py : dl_frame replay vectors with an injected cycle slip
# =============================================================================

import argparse
import os
import pickle
import sys
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.config import reset_config  # noqa: E402
from dl_model.cpr import CprOut  # noqa: E402
from dl_model.fixed import sat  # noqa: E402
from dl_model.foe import MARK_PILOT, FoeOut  # noqa: E402
from dl_model.frame import Frame  # noqa: E402
from dl_model.params import SYM_W, build  # noqa: E402
from dl_model.qam import FMT_QPSK, decision_code  # noqa: E402
from dl_model.unitio import (pack_complex, pack_dec, pack_fields, pack_ksb, parse_hex,  # noqa: E402
                             unpack_complex, unpack_fields, unpack_ksb, unpack_sb)


def turn(r, quarters):
    """Multiply [..., rail] by j^quarters, saturating the negation."""
    for _ in range(quarters % 4):
        r = np.stack([sat(-r[..., 1], SYM_W), r[..., 0]], axis=-1)
    return r


def tilt(point, degrees):
    """Move one [rail] point to degrees from the centre of its quadrant, keeping its magnitude."""
    radius = np.hypot(point[0], point[1])
    centre = np.arctan2(1 if point[1] >= 0 else -1, 1 if point[0] >= 0 else -1)
    angle = centre + np.radians(degrees)
    return np.array([sat(int(np.rint(radius * np.cos(angle))), SYM_W),
                     sat(int(np.rint(radius * np.sin(angle))), SYM_W)])


def main():
    parser = argparse.ArgumentParser(description="inject a cycle slip into frame_in.txt and rerun the model")
    parser.add_argument("in_dir", help="folder with frame_in.txt from replay_vectors.py")
    parser.add_argument("out_dir")
    parser.add_argument("--step", type=int, required=True, help="index of the step line of the slip")
    parser.add_argument("--lane", type=int, default=0)
    parser.add_argument("--quarters", type=int, default=1)
    parser.add_argument("--output", type=int, default=0, choices=(0, 1))
    parser.add_argument("--no-flag", action="store_true", help="leave in.jump clear at the slip")
    parser.add_argument("--tilt", type=float, default=0.0,
                        help="place the first pilot of the output from the slip on at this angle from its quadrant centre")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    parser.add_argument("--fmt", type=int, default=FMT_QPSK, choices=range(4),
                        help="fmt code of the stream, for the decisions and the rotation mask")
    args = parser.parse_args()

    sizes = build(args.build)
    s = sizes.symbols
    lines = open(os.path.join(args.in_dir, "frame_in.txt")).read().splitlines()
    bank, word = (int(v, 16) for v in lines[0].split()[1:3])
    cfg = replace(reset_config(), pilot_period=word & 255, pilot_groups=(word >> 8) & 255,
                  miss_limit=(word >> 16) & 15, hdr_thresh=(word >> 24) & 127, pilot_bank=1, fmt=args.fmt)
    frame = Frame(sizes, cfg)
    expect, written, pulses = [], [lines[0]], []
    step_index = 0
    tilt_left = args.tilt != 0.0
    for line in lines[1:]:
        fields = line.split()
        step, run, done, reject = (int(v, 16) for v in fields[1:5])
        search_sb, search_data, in_sb, r, dec, ksb, jump = (parse_hex(v) for v in fields[5:12])
        if done:
            frame.request_done()
        if reject:
            frame.request_rejected()
        if step:
            search = None
            if search_sb:
                sb = unpack_sb(search_sb)
                search = FoeOut(sb.seq, sb, unpack_complex(search_data, (2, s), SYM_W), None, None, None, sb.live)
            frame.search_step(search, lambda seq: cfg, run, bank)
            cpr = None
            if in_sb:
                sb = unpack_sb(in_sb)
                r_in = unpack_complex(r, (2, s), SYM_W)
                dec_in = unpack_fields(dec, (2, s), 6)
                jump_in = unpack_fields(jump, (2, s), 1)
                mark, known = unpack_ksb(ksb, s)

                # The slip turns the output from its symbol on, decided again on the grid of the format
                if step_index >= args.step:
                    first = args.lane if step_index == args.step else 0
                    o = args.output
                    r_in[o, first:] = turn(r_in[o, first:], args.quarters)
                    pilots = [lane for lane in range(first, s) if mark[o, lane] == MARK_PILOT]
                    if tilt_left and pilots:
                        r_in[o, pilots[0]] = tilt(r_in[o, pilots[0]], args.tilt)
                        tilt_left = False
                    dec_in[o] = decision_code(r_in[o], args.fmt)
                    if step_index == args.step and not args.no_flag:
                        jump_in[o, first] = 1
                    fields[8] = f"{pack_complex(r_in, SYM_W):x}"
                    fields[9] = f"{pack_dec(dec_in):x}"
                    fields[11] = f"{pack_fields(jump_in, 1):x}"
                cpr = CprOut(sb, r_in, dec_in, None, jump_in, mark, known, sb.live)
            out = frame.output_step(cpr)
            if out is not None and out.sb is not None:
                expect.append((out.sb.seq, int(out.valid), int(out.sf_start), int(out.abort),
                               pack_complex(out.r, SYM_W), pack_dec(out.dec), pack_ksb(out.ksb_mark, out.ksb_known)))
            if frame.cslip.any():
                pulses.append((step_index, frame.cslip.astype(int).tolist()))
            step_index += 1
        frame.request()
        written.append(" ".join(fields))

    os.makedirs(args.out_dir, exist_ok=True)
    with open(os.path.join(args.out_dir, "frame_in.txt"), "w") as handle:
        handle.write("\n".join(written) + "\n")
    with open(os.path.join(args.out_dir, "frame_expect.pkl"), "wb") as handle:
        pickle.dump(expect, handle)
    with open(os.path.join(args.out_dir, "frame_pulses.txt"), "w") as handle:
        for step_index, bits in pulses:
            handle.write(f"P {step_index} {bits[0] | bits[1] << 1:x}\n")
    print(f"frame: {len(expect)} expected records, slip pulses at steps {pulses}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
