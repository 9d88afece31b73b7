#!/usr/bin/env python3
# =============================================================================
# rest_loss.py : full-build BER at rest split by cause
# =============================================================================

import argparse
import concurrent.futures
import dataclasses
import math
import os
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import float_model as fm  # noqa: E402
import penalty  # noqa: E402
from ber_curves import ber_awgn, ebn0_for_ber  # noqa: E402
from dl_model.params import build  # noqa: E402

LONG_WINDOW = 1024
ERR_CTRL    = 0x064
CTRL        = 0x008
CMA_RADIUS  = 0x200
ERR_RDE     = 1
ERR_DD      = 2
ERR_FORCE   = 1 << 4

# Error modes forced in tracking in the bit-true model
FORCED_MODES = {"rde": ERR_RDE, "dd": ERR_DD}

# Gain of the DD-LMS error against the radial gain of CMA at unit radius.
# CMA near convergence acts on the radial part of the error only, so a DD-LMS
# error of gain 1 on both rails loads the delayed update as much as CMA, and
# gain 2 doubles the loop gain, which at step shift 10 and D = 52 sits at the
# edge of stability (CMA at step shift 9 diverges).
DD_GAIN = 1.0

# DD-LMS is committed in tracking, at this input block, and the count of a
# DD run starts SETTLE_FRAMES superframes after it
DD_BLOCK      = 2200
SETTLE_FRAMES = 40

# Float chains: name, update delay (0 for the build's D), CPR window, error
CHAINS = [
    ("cma_nodelay_long", 1, LONG_WINDOW, "cma"),
    ("cma_long",         0, LONG_WINDOW, "cma"),
    ("cma",              0, 32,          "cma"),
    ("dd",               0, 32,          "dd"),
]

# DD-LMS with one suspect changed at a time (--dd-variants): error gain,
# saturation of the error, phase of the previous block, sent symbols as
# decisions, and CMA at twice the step
VARIANTS = [
    ("dd_gain2",        0, 32, "dd_gain2"),
    ("dd_nosat",        0, 32, "dd_nosat"),
    ("dd_prev_block",   0, 32, "dd_prev_block"),
    ("dd_sent",         0, 32, "dd_sent"),
    ("cma_double_step", 0, 32, "cma_double_step"),
]


# =============================================================================
# Floating-point DD-LMS equalizer
# =============================================================================
class DdEqualizer(fm.Equalizer):
    """CMA before dd_start, then DD-LMS on decisions after a per-block phase.

    The phase is the fourth-power estimate over the block, so the error has
    no carrier loop ahead of it. sent, when given, holds the transmitted
    symbols aligned with the output and replaces the decisions.
    """

    def __init__(self, cfg, radius, dd_start, gain=DD_GAIN, previous_block=False, sent=None):
        super().__init__(cfg, radius)
        self.dd_start = dd_start
        self.gain = gain
        self.previous_block = previous_block
        self.sent = sent
        self.last_theta = None

    def block_error(self, block, y, pick):
        z = y[:, pick]
        theta = np.angle(-np.sum(y ** 4, axis=1)) / 4
        used = self.last_theta if self.previous_block and self.last_theta is not None else theta
        self.last_theta = theta
        if block < self.dd_start:
            return z * (np.abs(z) ** 2 - self.radius)
        turn = np.exp(-1j * used)[:, None]
        rotated = z * turn
        if self.sent is not None:
            decision = self.sent_decision(block, pick, rotated)
        else:
            decision = (np.sign(rotated.real) + 1j * np.sign(rotated.imag)) / math.sqrt(2)
        return self.gain * (rotated - decision) * np.conj(turn)

    def sent_decision(self, block, pick, rotated):
        """Sent symbols in the quarter turn of the decisions, unit power."""
        sent = self.sent[:, block * self.cfg.symbols + pick] * math.sqrt(2)
        decision = np.sign(rotated.real) + 1j * np.sign(rotated.imag)
        turn = quarter_turns(np.sum(decision * np.conj(sent), axis=1))
        return sent * turn[:, None] / math.sqrt(2)


def quarter_turns(value):
    return np.exp(1j * math.pi / 2 * np.round(np.angle(value) / (math.pi / 2)))


def sent_alignment(y, symbols, span=4096, reach=512):
    """Transmitted symbols aligned with the equalizer output y, per output.

    The polarization and the offset, within reach symbols, are those of the
    largest correlation over span symbols from the middle of y.
    """
    start = y.shape[1] // 2
    aligned = np.empty((2, y.shape[1]), dtype=complex)
    for out in range(2):
        segment = y[out, start:start + span]
        best = None
        for pol in range(2):
            for lag in range(-reach, reach):
                value = abs(np.vdot(symbols[pol, start + lag:start + lag + span], segment))
                if best is None or value > best[2]:
                    best = (pol, lag, value)
        pol, lag, _ = best
        index = np.clip(np.arange(y.shape[1]) + lag, 0, symbols.shape[1] - 1)
        aligned[out] = symbols[pol, index]
    return aligned


def equalizer_for(error, cfg, const, sent=None):
    if error == "cma_double_step":
        return fm.Equalizer(dataclasses.replace(cfg, mu_shift=cfg.mu_shift - 1), const.radius_cma)
    if error == "cma":
        return fm.Equalizer(cfg, const.radius_cma)
    if error == "dd_nosat":
        cfg = dataclasses.replace(cfg, err_saturate=False)
    return DdEqualizer(cfg, const.radius_cma, DD_BLOCK, gain=2.0 if error == "dd_gain2" else DD_GAIN,
                       previous_block=error == "dd_prev_block", sent=sent)


def float_chain(args):
    name, samples, symbols, cfg, window, error = args
    const = fm.Constellation("qpsk")
    x = fm.timing_recovery(fm.dc_agc(samples), cfg)
    x = fm.normalize(x) * cfg.eq_input_scale
    sent = None
    if error == "dd_sent":
        # A CMA pass of the same chain fixes the alignment of the sent symbols
        sent = sent_alignment(fm.Equalizer(cfg, const.radius_cma).run(x), symbols)
    y = equalizer_for(error, cfg, const, sent).run(x)

    # The long window stands for an ideal phase at rest, so it runs without
    # the frequency loop, whose jitter it could not follow
    if window != LONG_WINDOW:
        y = fm.frequency_recovery(y, cfg)
    r, _ = fm.viterbi_viterbi(fm.normalize(y), window)
    return name, fm.Scorer(symbols, "qpsk", cfg.frame).errors_by_frame(r)


def least_squares(args):
    name, samples, symbols, cfg = args
    r = penalty.least_squares(fm.dc_agc(samples), symbols, cfg)
    return name, fm.Scorer(symbols, "qpsk", cfg.frame).errors_by_frame(r)


def bit_true(args):
    name, run_dir, symbols, cfg = args
    _, frames = penalty.run_bit_true(run_dir, build("full"))
    return name, fm.Scorer(symbols, "qpsk", cfg.frame).beat_errors(frames)


# =============================================================================
# Stimulus
# =============================================================================
def static_channel(angle, phase):
    """Channel of the float model after a fixed Jones rotation and carrier phase."""
    original = fm.channel

    def channel(tx, fiber, fmt, rng, sps=2):
        x = tx.samples
        cos, sin = math.cos(angle), math.sin(angle)
        tx.samples = np.stack([cos * x[0] - sin * x[1], sin * x[0] + cos * x[1]]) * np.exp(1j * phase)
        return original(tx, fiber, fmt, rng, sps)
    return channel


def add_mode_commit(run_dir, mode):
    """Force an error mode through ERR_CTRL and a commit at input block DD_BLOCK."""
    path = os.path.join(run_dir, "input.txt")
    lines = open(path).read().splitlines()
    blocks = 0
    for index, line in enumerate(lines):
        if line.startswith("I "):
            blocks += 1
            if blocks == DD_BLOCK:
                word = (CMA_RADIUS << 16) | ERR_FORCE | mode
                lines[index:index] = [f"W {ERR_CTRL:03x} {word:08x} f", "G", "G",
                                      f"W {CTRL:03x} 00000001 f", "G", "G"]
                break
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# =============================================================================
# Report
# =============================================================================
def figures(counts, span, ebn0_db):
    errors, bits = fm.total(counts, span)
    ber = errors / bits if bits else float("nan")
    loss = ebn0_db - ebn0_for_ber("qpsk", ber) if bits and 0 < ber < 0.1 else float("nan")
    return errors, bits, ber, loss


def main():
    parser = argparse.ArgumentParser(description="BER at rest of the full build, split by cause")
    parser.add_argument("--dir", default="build/rest_loss")
    parser.add_argument("--ebn0", type=float, default=7.0)
    parser.add_argument("--bits", type=int, default=1 << 20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mu", type=int, nargs="+", default=[10, 11, 13])
    parser.add_argument("--samp", type=int, default=32, help="N_samp of every run")
    parser.add_argument("--bit-true", action="store_true", help="also run the bit-true model")
    parser.add_argument("--angle", type=float, default=0.0, help="fixed Jones rotation in rad")
    parser.add_argument("--phase", type=float, default=0.0, help="fixed carrier phase in rad")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--dd-variants", action="store_true",
                        help="also run the float DD-LMS with one suspect changed at a time")
    args = parser.parse_args()
    if args.angle or args.phase:
        fm.channel = static_channel(args.angle, args.phase)

    sizes = build("full")
    penalty.NUM_SAMP = args.samp
    work = []
    spans = {}
    for mu in args.mu:
        run_dir = os.path.join(args.dir, f"mu{mu}")
        penalty.make_link(run_dir, args.ebn0, args.bits, args.seed, False, mu, [])
        symbols = np.load(os.path.join(run_dir, "tx_symbols.npy"))
        frames = symbols.shape[1] // penalty.frame_format().length
        cfg = penalty.receiver_config(sizes, mu)
        dd_first = DD_BLOCK * sizes.symbols // penalty.frame_format().length + SETTLE_FRAMES
        samples = None
        for name, delay, window, error in CHAINS + (VARIANTS if args.dd_variants else []):
            if samples is None:
                cycles, _ = penalty.read_input(os.path.join(run_dir, "input.txt"))
                samples = penalty.input_samples(cycles, sizes.lanes)
            chain_cfg = dataclasses.replace(cfg, update_delay=delay or sizes.upd_delay)
            key = (mu, name)
            spans[key] = range(dd_first if error.startswith("dd") else penalty.FIRST_FRAME, frames)
            work.append((float_chain, (key, samples, symbols, chain_cfg, window, error)))
        if mu == args.mu[0]:
            spans[(0, "least_squares")] = range(penalty.FIRST_FRAME, frames)
            work.append((least_squares, ((0, "least_squares"), samples, symbols, cfg)))
        if args.bit_true:
            spans[(mu, "bit_true")] = range(penalty.FIRST_FRAME, frames)
            work.append((bit_true, ((mu, "bit_true"), run_dir, symbols, cfg)))
            for mode, code in FORCED_MODES.items():
                mode_dir = os.path.join(args.dir, f"mu{mu}_{mode}")
                penalty.make_link(mode_dir, args.ebn0, args.bits, args.seed, False, mu, [])
                add_mode_commit(mode_dir, code)
                spans[(mu, f"bit_true_{mode}")] = range(dd_first, frames)
                work.append((bit_true, ((mu, f"bit_true_{mode}"), mode_dir, symbols, cfg)))

    results = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(function, item) for function, item in work]
        for job in concurrent.futures.as_completed(jobs):
            key, counts = job.result()
            results[key] = figures(counts, spans[key], args.ebn0)
            errors, bits, ber, loss = results[key]
            print(f"mu {key[0]:>2} {key[1]:<18} {errors:>7} {bits:>9} BER {ber:.3e} loss {loss:5.2f} dB",
                  flush=True)

    bound = float(ber_awgn("qpsk", args.ebn0 - 1.5))
    print(f"\nEb/N0 {args.ebn0:g} dB, N_samp {args.samp}, AWGN BER {float(ber_awgn('qpsk', args.ebn0)):.3e}, "
          f"test bound {bound:.3e}")
    print(f"{'mu':>3} {'chain':<18} {'BER':>10} {'loss dB':>8} {'bound':>6}")
    for key in sorted(results):
        _, _, ber, loss = results[key]
        print(f"{key[0]:>3} {key[1]:<18} {ber:>10.3e} {loss:>8.2f} {'met' if ber <= bound else 'missed':>6}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
