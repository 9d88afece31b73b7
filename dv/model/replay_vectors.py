#!/usr/bin/env python3
# =============================================================================
# replay_vectors.py : unit vectors for the replay harnesses from a model run
# =============================================================================

import argparse
import os
import pickle
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.params import MU_W, POS_W, build, build_for_data_width  # noqa: E402
from dl_model.top import Top  # noqa: E402
from dl_model.unitio import (pack_complex, pack_dec, pack_fields, pack_ksb,  # noqa: E402
                             pack_phase, pack_sb)
from dl_model.vectors import read_input  # noqa: E402

UNITS = ("ted", "itp", "mimo", "grad", "err", "foe", "cpr", "frame", "demap", "mon")


# =============================================================================
# Hooks per unit: each wraps one step function of a fresh datapath
# =============================================================================
def hook(top, unit, lines, expect, cycle_state):
    dp = top.dp
    sizes = top.build

    if unit == "ted":
        original = dp.ted.step

        def step(count, on_time, values, cfg, run):
            lines.append(f"S {count} {on_time} {pack_complex(values, 10):x}")
            fields = original(count, on_time, values, cfg, run)
            expect.append((fields.count, fields.on_time, pack_fields(fields.base, sizes.base_w),
                           pack_fields(fields.mu, MU_W), fields.lock))
            return fields
        dp.ted.step = step

    elif unit == "itp":
        original = dp.front.step

        def step(data, fields, agc_gain=0):
            cycle_state["line"] = (f"S {pack_complex(data, 10):x} 0 {agc_gain:x} {fields.count} "
                                   f"{fields.on_time} {pack_fields(fields.base, sizes.base_w):x} "
                                   f"{pack_fields(fields.mu, MU_W):x} {fields.lock:x}")
            return original(data, fields, agc_gain)
        dp.front.step = step

    elif unit == "mimo":
        original = dp.mimo.step

        def step(seq, data, block, coef, cfg):
            load, tag, taps = (0, 0, 0) if coef is None else (1, coef[0], pack_complex(coef[1], 10))
            lines.append(f"S {pack_sb(block):x} {pack_complex(data, 10):x} {load:x} {tag:x} {taps:x}")
            out = original(seq, data, block, coef, cfg)
            expect.append(None if out is None else (out[1].seq, pack_complex(out[0], 10)))
            return out
        dp.mimo.step = step

    elif unit == "grad":
        original = dp.grad.step

        def step(seq, data, block, err_in, eq_init, tap, cfg_of_seq, eq_kick=0):
            if err_in is None:
                words = (0, 0, 0)
            else:
                words = (err_in[0], int(err_in[1]), pack_complex(err_in[2], 8))
            lines.append(f"S {pack_sb(block):x} {pack_complex(data, 10):x} {words[0]:x} {words[1]:x} "
                         f"{words[2]:x} {int(eq_init):x} {int(eq_kick):x}")
            out = original(seq, data, block, err_in, eq_init, tap, cfg_of_seq, eq_kick)
            expect.append(None if out is None else (out[0], pack_complex(out[1], 10)))
            return out
        dp.grad.step = step

    elif unit == "err":
        original = dp.err.step

        def step(cpr_out, eq_run, cfg, ctl_mode=0, lanes=None, state=None):
            code = 0 if state is None else state
            if cpr_out is None:
                lines.append(f"S 0 0 0 0 {int(eq_run)} {ctl_mode} {code}")
            else:
                lines.append(f"S {pack_sb(cpr_out.sb):x} {pack_complex(cpr_out.r, 10):x} "
                             f"{pack_phase(cpr_out.theta):x} {pack_dec(cpr_out.dec):x} {int(eq_run)} {ctl_mode} {code}")
            out = original(cpr_out, eq_run, cfg, ctl_mode, lanes, state=state)
            expect.append(None if out is None or not out[1] else (out[0], pack_complex(out[2], 8)))
            return out
        dp.err.step = step

    elif unit == "foe":
        original = dp.foe.step

        def step(mimo_out, cfg, foe_run, map_state, banks):
            sb = 0 if mimo_out is None else pack_sb(mimo_out[1])
            data = 0 if mimo_out is None else pack_complex(mimo_out[0], 10)
            if map_state is None:
                valid, target, sel, pos = 0, 0, 0, 0
            else:
                valid, target, sel_list, pos_list = map_state
                sel = sel_list[0] | (sel_list[1] << 1)
                pos = pos_list[0] | (pos_list[1] << POS_W)
            lines.append(f"S {sb:x} {data:x} {int(foe_run)} {int(valid)} {target:x} {sel:x} {pos:x}")
            out = original(mimo_out, cfg, foe_run, map_state, banks)
            expect.append(None if out is None or out.sb is None else (
                out.sb.seq, pack_complex(out.data, 10), pack_ksb(out.ksb_mark, out.ksb_known),
                pack_phase(out.phase)))
            return out
        dp.foe.step = step

    elif unit == "cpr":
        original = dp.cpr.step

        def step(foe_out, cfg, lane_fmt=None):
            if foe_out is None or foe_out.sb is None or not foe_out.live:
                lines.append("S 0 0 0 0")
            else:
                lines.append(f"S {pack_sb(foe_out.sb):x} {pack_complex(foe_out.data, 10):x} "
                             f"{pack_ksb(foe_out.ksb_mark, foe_out.ksb_known):x} {pack_phase(foe_out.phase):x}")
            out = original(foe_out, cfg, lane_fmt)
            expect.append(None if out is None or not out.live else (
                out.sb.seq, pack_complex(out.r, 10), pack_dec(out.dec), pack_phase(out.theta)))
            return out
        dp.cpr.step = step

    elif unit == "frame":
        search = dp.frame.search_step
        output = dp.frame.output_step

        def search_step(foe_out, cfg_of_seq, frame_run, bank):
            cycle_state["run"] = int(frame_run)
            cycle_state["search"] = (0, 0) if foe_out is None or foe_out.sb is None else (
                pack_sb(foe_out.sb), pack_complex(foe_out.data, 10))
            return search(foe_out, cfg_of_seq, frame_run, bank)

        def output_step(cpr_out, *args):
            cycle_state["in"] = (0, 0, 0, 0, 0) if cpr_out is None or cpr_out.sb is None else (
                pack_sb(cpr_out.sb), pack_complex(cpr_out.r, 10), pack_dec(cpr_out.dec),
                pack_ksb(cpr_out.ksb_mark, cpr_out.ksb_known), pack_fields(cpr_out.jump.astype(int), 1))
            out = output(cpr_out, *args)
            if out is not None and out.sb is not None:
                expect.append((out.sb.seq, int(out.valid), int(out.sf_start), int(out.abort),
                               pack_complex(out.r, 10), pack_dec(out.dec), pack_ksb(out.ksb_mark, out.ksb_known)))
            return out
        dp.frame.search_step = search_step
        dp.frame.output_step = output_step

    elif unit == "mon":
        original = dp.mon.step

        def step(frm, settled, lock, cfg, err=None, foe_loaded=1, foe_perr=0, foe_final=1, cpr=None):
            err_valid = int(err is not None and bool(err[1]))
            err_word = pack_complex(err[2], 8) if err is not None else 0
            cycle_state["mon"] = (int(settled), int(lock), pack_sb(frm.sb), int(frm.valid), int(frm.sf_start),
                                  pack_complex(frm.r, 10), pack_ksb(frm.ksb_mark, frm.ksb_known),
                                  err_valid, err_word, int(foe_loaded), int(foe_perr))
            out = original(frm, settled, lock, cfg, err, foe_loaded, foe_perr, foe_final, cpr=cpr)
            ctl = dp.ctl
            expect.append((ctl.state, ctl.eq_init, ctl.smp_target, ctl.track, ctl.ted_run, ctl.nv,
                           ctl.err_mode))
            return out
        dp.mon.step = step

    elif unit == "demap":
        original = dp.packer.step
        lines.append(f"F {dp.stages['demap'].active.fmt}")

        def step(frm, track, nv, fmt):
            csr = top.csr
            tail = f"{int(track)} {nv:x} {int(csr.pend)} {csr.target:x} {csr.cfg.fmt}"
            if frm is None or frm.sb is None:
                lines.append(f"S 0 0 0 0 0 0 0 {tail}")
            else:
                lines.append(f"S {pack_sb(frm.sb):x} {int(frm.valid)} {int(frm.sf_start)} {int(frm.abort)} "
                             f"{pack_complex(frm.r, 10):x} {pack_dec(frm.dec):x} "
                             f"{pack_ksb(frm.ksb_mark, frm.ksb_known):x} {tail}")
            return original(frm, track, nv, fmt)
        dp.packer.step = step


def main():
    parser = argparse.ArgumentParser(description="replay vectors of one unit from a model run")
    parser.add_argument("run_dir")
    parser.add_argument("unit", choices=UNITS)
    parser.add_argument("out_dir")
    parser.add_argument("--build", choices=("full", "reduced", "formal"))
    parser.add_argument("--sample-only", action="store_true",
                        help="drop APB writes and hold agc_run = ted_run = 1, as the sample harnesses do")
    args = parser.parse_args()

    cycles, bits = read_input(os.path.join(args.run_dir, "input.txt"))
    sizes = build(args.build) if args.build else build_for_data_width(bits)
    if args.sample_only:
        for cycle in cycles:
            cycle.writes = []
    top = Top(sizes)
    if args.sample_only:
        top.dp.ted_run = 1
        top.dp.mon.step = lambda *a, **k: None

    lines, expect, state = [], [], {}
    answers = top._deliver_answers

    def deliver():
        state["done"] = int(0 in top.dp.done_next)
        state["reject"] = int(0 in top.dp.reject_next)
        answers()
    top._deliver_answers = deliver

    hooked = None
    loss = 0
    for cycle in cycles:
        if top.dp is not hooked:
            hooked = top.dp
            lines, expect = [], []
            hook(top, args.unit, lines, expect, state)
        state.clear()
        settled_now, lock_now = int(top.dp.ingress.agc_settled), int(top.dp.frame.lock)
        offered = dict(top.dp.raised)
        top.step_cycle(cycle)
        if args.unit == "itp":
            for port, (target, direction) in sorted(offered.items()):
                lines.append(f"R {port} {target:x} {direction}")
            lines.append(state.get("line", "G"))
            if top.dp.released is not None:
                expect.append((pack_sb(top.dp.released), pack_complex(top.dp.released.samples(), 10)))
        elif args.unit == "mon" and top.dp is hooked:
            # The loss pulse reaches dl_mon in the cycle after the evaluating step
            if "mon" in state:
                m = state["mon"]
                lines.append(f"C 1 {m[0]} {m[1]} {loss} {m[2]:x} {m[3]} {m[4]} {m[5]:x} {m[6]:x} "
                             f"{m[7]} {m[8]:x} {m[9]} {m[10]:x}")
            else:
                lines.append(f"C 0 {settled_now} {lock_now} {loss} 0 0 0 0 0 0 0 0 0")
            loss = int(top.dp.frame.loss_pulse and "mon" in state)
        elif args.unit == "frame" and top.dp is hooked:
            if "search" in state:
                s, i = state["search"], state["in"]
                lines.append(f"C 1 {state['run']} {state.get('done', 0)} {state.get('reject', 0)} "
                             f"{s[0]:x} {s[1]:x} {i[0]:x} {i[1]:x} {i[2]:x} {i[3]:x} {i[4]:x}")
            else:
                lines.append(f"C 0 {top.dp.ctl.frame_run} {state.get('done', 0)} {state.get('reject', 0)} "
                             "0 0 0 0 0 0 0")

    os.makedirs(args.out_dir, exist_ok=True)
    header = ""
    if args.unit in ("frame", "foe"):
        frame_word = [w for c in cycles for (a, w, _) in c.writes if a == 0x78]
        header = f"P {top.csr.pilot[1]:x} {frame_word[-1] if frame_word else 0x6C041F40:x}\n"
    with open(os.path.join(args.out_dir, f"{args.unit}_in.txt"), "w") as handle:
        handle.write(header + "\n".join(lines) + "\n")
    with open(os.path.join(args.out_dir, f"{args.unit}_expect.pkl"), "wb") as handle:
        pickle.dump(expect, handle)
    print(f"{args.unit}: {len(lines)} lines, {len(expect)} expected records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
